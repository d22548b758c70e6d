import os
import re
from pathlib import Path


def read_localparams(*paths):
    """Integer localparams of the include files, in file order."""
    names = {}
    pattern = re.compile(r"^\s*localparam\s+(\w+)\s*=\s*([^;]+);")
    for path in paths:
        for line in Path(path).read_text().splitlines():
            match = pattern.match(line)
            if not match:
                continue
            expression = match.group(2).strip()
            if "'" in expression:
                expression = re.sub(r"\d+'[dD](\d+)", r"\1", expression)
                expression = re.sub(r"\d+'[hH]([0-9a-fA-F_]+)", lambda m: str(int(m.group(1).replace("_", ""), 16)), expression)
            try:
                names[match.group(1)] = int(eval(expression, {"__builtins__": {}}, dict(names)))
            except (NameError, SyntaxError, TypeError):
                pass
    return names


def include_dir():
    root = Path(os.environ.get("CPT_ROOT", Path(__file__).resolve().parents[2]))
    return root / "rtl" / "include"


P = read_localparams(include_dir() / "cpt_defs.vh", include_dir() / "cpt_rec.vh")


def field(value, lsb, width):
    return (value >> lsb) & ((1 << width) - 1)
