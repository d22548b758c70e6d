import copy

RESP_OKAY = 0
RESP_EXOKAY = 1
RESP_SLVERR = 2
RESP_DECERR = 3

PAGE_BITS = 12
PAGE_SIZE = 1 << PAGE_BITS
ADDRESS_MASK = (1 << 40) - 1
BEAT_BYTES = 32
LINE_BYTES = 64


class Memory:
    """Sparse byte image of the 40-bit read address space with error marks per 32-byte beat.

    Unwritten bytes read as zero. An error mark is persistent: every read of
    that beat returns its response code.
    """

    def __init__(self):
        self.pages = {}
        self.errors = {}

    @classmethod
    def from_array(cls, base, array):
        """Memory holding the bytes of a NumPy array (or bytes) at ``base``."""
        memory = cls()
        memory.write(base, bytes(memoryview(array).cast("B")) if not isinstance(array, (bytes, bytearray)) else array)
        return memory

    def write(self, address, data):
        address &= ADDRESS_MASK
        position = 0
        while position < len(data):
            page_number = ((address + position) & ADDRESS_MASK) >> PAGE_BITS
            page_offset = (address + position) & (PAGE_SIZE - 1)
            count = min(len(data) - position, PAGE_SIZE - page_offset)
            page = self.pages.get(page_number)
            if page is None:
                page = bytearray(PAGE_SIZE)
                self.pages[page_number] = page
            page[page_offset:page_offset + count] = data[position:position + count]
            position += count

    def read(self, address, length):
        address &= ADDRESS_MASK
        result = bytearray()
        position = 0
        while position < length:
            page_number = ((address + position) & ADDRESS_MASK) >> PAGE_BITS
            page_offset = (address + position) & (PAGE_SIZE - 1)
            count = min(length - position, PAGE_SIZE - page_offset)
            page = self.pages.get(page_number)
            if page is None:
                result += bytes(count)
            else:
                result += page[page_offset:page_offset + count]
            position += count
        return bytes(result)

    def set_error(self, address, response=RESP_SLVERR):
        self.errors[(address & ADDRESS_MASK) // BEAT_BYTES] = response

    def clear_error(self, address=None):
        if address is None:
            self.errors.clear()
        else:
            self.errors.pop((address & ADDRESS_MASK) // BEAT_BYTES, None)

    def beat_response(self, address):
        return self.errors.get((address & ADDRESS_MASK) // BEAT_BYTES, RESP_OKAY)

    def range_has_error(self, address, length):
        first = (address & ADDRESS_MASK) // BEAT_BYTES
        last = ((address & ADDRESS_MASK) + length - 1) // BEAT_BYTES
        return any(self.errors.get(beat, RESP_OKAY) >= RESP_SLVERR for beat in range(first, last + 1))

    def snapshot(self):
        return copy.deepcopy(self)
