import os

LENGTHS = ("ci", "long")


def run_length():
    """The run length named by CPT_TEST_LENGTH, ci unless set."""
    value = os.environ.get("CPT_TEST_LENGTH", "ci") or "ci"
    if value not in LENGTHS:
        raise ValueError(f"CPT_TEST_LENGTH={value!r}, expected one of {', '.join(LENGTHS)}")
    return value


def by_length(ci, long):
    """The CI figure of a random or soak test, or its full figure under make test-long."""
    return long if run_length() == "long" else ci
