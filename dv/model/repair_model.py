# =============================================================================
# repair_model.py
# Reference model of repair images, fuse entries and chains
# =============================================================================
"""Reference model of repair delivery, written from the interface
specification, section 7 (repair register, chain protocol, fuse entries,
fuse load and fuse programming) and section 6.7 (repair window).

Running this file checks the model on hand-made cases.
"""

from dataclasses import dataclass, field

# -----------------------------------------------------------------------------
# Slice constants
# -----------------------------------------------------------------------------
NUM_MACROS = 136
NUM_GROUPS = 17
NUM_SLOTS = 8
DATA_MACROS = 128
SPARE_ROWS = 4
SPARE_IOS = 4

FUSE_WORDS = 128
FUSE_WORD_W = 32
ENTRY_W = 20
NUM_ENTRIES = (FUSE_WORDS * FUSE_WORD_W) // ENTRY_W
ENTRY_MASK = (1 << ENTRY_W) - 1
KIND_MASK = 0x3

KIND_EMPTY = 0
KIND_ROW = 1
KIND_IO = 2
KIND_INVALID = 3

ROW_SLOT_W = 10
IO_SLOT_W = 9
IO_SLOT_BASE = SPARE_ROWS * ROW_SLOT_W
REG_W = IO_SLOT_BASE + SPARE_IOS * IO_SLOT_W
CHAIN_W = NUM_SLOTS * REG_W

# Outcome codes kept per macro
RES_NOT_RUN = 0
RES_NO_FAULT = 1
RES_REPAIRED = 2
RES_IRR_PARENT = 3
RES_IRR_CHILD = 4
RES_IRR_MUST = 5
RES_IRR_SEARCH = 6
RES_ABORTED = 7

# Error codes
ERR_NONE = 0
ERR_IMAGE_VALID = 2
ERR_FUSE_ENTRY = 3
ERR_FUSE_FULL = 4
ERR_FUSE_VERIFY = 5
ERR_CHAIN = 6

# Repair window word fields
WIN_ADDR_MASK = 0x1FF
WIN_EN = 1 << 16
WIN_FUSED = 1 << 17
WIN_STATUS_SHIFT = 24


def is_tag_macro(macro):
    return macro >= DATA_MACROS


def macro_rows(macro):
    return 512 if is_tag_macro(macro) else 256


def macro_ios(macro):
    return 72 if is_tag_macro(macro) else 144


def macro_words(macro):
    return 2048 if is_tag_macro(macro) else 1024


def group_of(macro):
    return macro // NUM_SLOTS


# -----------------------------------------------------------------------------
# Fuse entries
# -----------------------------------------------------------------------------
def ones(value):
    return bin(value).count("1")


def encode_entry(kind, macro, addr):
    """Entry with odd parity over bits 19:0."""
    assert 0 <= kind <= 3 and 0 <= macro < 256 and 0 <= addr < 512
    body = kind | (macro << 2) | (addr << 10)
    parity = 0 if ones(body) % 2 else 1
    return body | (parity << 19)


def decode_entry(raw):
    return {
        "kind": raw & KIND_MASK,
        "macro": (raw >> 2) & 0xFF,
        "addr": (raw >> 10) & 0x1FF,
        "parity": (raw >> 19) & 1,
    }


def check_entry(raw, used_rows=None, used_ios=None):
    """Classify one entry: ('empty', None), ('good', None) or ('bad', reason).

    used_rows and used_ios map a macro to its slots already taken by earlier
    good entries; without them the free-slot rule is not applied.
    """
    if raw == 0:
        return "empty", None
    fields = decode_entry(raw)
    kind = fields["kind"]
    macro = fields["macro"]
    addr = fields["addr"]
    if kind == KIND_EMPTY:
        return "bad", "kind 0 with bits set"
    if kind == KIND_INVALID:
        return "bad", "kind 3"
    if ones(raw) % 2 == 0:
        return "bad", "parity"
    if macro >= NUM_MACROS:
        return "bad", "macro out of range"
    limit = macro_rows(macro) if kind == KIND_ROW else macro_ios(macro)
    if addr >= limit:
        return "bad", "address out of range"
    if kind == KIND_ROW and used_rows is not None and used_rows.get(macro, 0) >= SPARE_ROWS:
        return "bad", "no free row slot"
    if kind == KIND_IO and used_ios is not None and used_ios.get(macro, 0) >= SPARE_IOS:
        return "bad", "no free I/O slot"
    return "good", None


def entry_bits(index):
    """(word, shift, width) pieces of entry index, lowest fuse bit first."""
    assert 0 <= index < NUM_ENTRIES
    pieces = []
    bit = ENTRY_W * index
    left = ENTRY_W
    while left:
        word = bit // FUSE_WORD_W
        shift = bit % FUSE_WORD_W
        width = min(left, FUSE_WORD_W - shift)
        pieces.append((word, shift, width))
        bit += width
        left -= width
    return pieces


def entry_word_masks(index, value=ENTRY_MASK):
    """{word: bits of value placed in that word} for entry index."""
    masks = {}
    offset = 0
    for word, shift, width in entry_bits(index):
        part = (value >> offset) & ((1 << width) - 1)
        masks[word] = part << shift
        offset += width
    return masks


def kind_word(index):
    """Word holding the kind bits of entry index (both kind bits share a word)."""
    return (ENTRY_W * index) // FUSE_WORD_W


def straddles(index):
    return len(entry_bits(index)) > 1


# -----------------------------------------------------------------------------
# Fuse store
# -----------------------------------------------------------------------------
class FuseStore:
    """128 words of one-time-programmable bits with per-word refuse masks."""

    def __init__(self, words=None):
        self.words = list(words) if words is not None else [0] * FUSE_WORDS
        self.refuse = [0] * FUSE_WORDS

    def copy(self):
        other = FuseStore(self.words)
        other.refuse = list(self.refuse)
        return other

    def program(self, word, data):
        self.words[word] |= data & ~self.refuse[word] & 0xFFFFFFFF

    def read(self, word):
        return self.words[word]

    def get_entry(self, index):
        value = 0
        offset = 0
        for word, shift, width in entry_bits(index):
            value |= ((self.words[word] >> shift) & ((1 << width) - 1)) << offset
            offset += width
        return value

    def put_entry(self, index, value):
        """Overwrite entry index with value, as a backdoor write would."""
        for word, mask in entry_word_masks(index).items():
            self.words[word] &= ~mask
        for word, bits in entry_word_masks(index, value).items():
            self.words[word] |= bits

    def refuse_entry_bits(self, index, entry_bit_mask):
        """Make the given bits of entry index refuse to blow."""
        for word, bits in entry_word_masks(index, entry_bit_mask).items():
            self.refuse[word] |= bits

    def entries(self):
        return [self.get_entry(j) for j in range(NUM_ENTRIES)]

    def last_used(self):
        """Index of the last non-empty entry, or -1 for a blank store."""
        last = -1
        for j in range(NUM_ENTRIES):
            if self.get_entry(j):
                last = j
        return last


def store_from_entries(entries, start=0):
    """A store holding the given raw entries from index start on."""
    store = FuseStore()
    for offset, value in enumerate(entries):
        store.put_entry(start + offset, value)
    return store


# -----------------------------------------------------------------------------
# Repair image
# -----------------------------------------------------------------------------
@dataclass
class Slot:
    en: bool = False
    addr: int = 0
    fused: bool = False


@dataclass
class MacroImage:
    rows: list = field(default_factory=lambda: [Slot() for _ in range(SPARE_ROWS)])
    ios: list = field(default_factory=lambda: [Slot() for _ in range(SPARE_IOS)])
    outcome: int = RES_NOT_RUN

    def slots(self, kind):
        return self.rows if kind == KIND_ROW else self.ios

    def used(self, kind):
        return sum(1 for slot in self.slots(kind) if slot.en)

    def free(self, kind):
        return len(self.slots(kind)) - self.used(kind)

    def place(self, kind, addr, fused=False):
        """Put addr into the next free slot of its kind; return the slot index."""
        for k, slot in enumerate(self.slots(kind)):
            if not slot.en:
                slot.en = True
                slot.addr = addr
                slot.fused = fused
                return k
        raise ValueError("no free slot")


@dataclass
class LoadResult:
    first_bad: int = None
    bad: list = field(default_factory=list)

    @property
    def error(self):
        return ERR_FUSE_ENTRY if self.first_bad is not None else ERR_NONE


class RepairImage:
    def __init__(self):
        self.macros = [MacroImage() for _ in range(NUM_MACROS)]
        self.valid = False

    def copy(self):
        other = RepairImage()
        other.valid = self.valid
        for m in range(NUM_MACROS):
            src = self.macros[m]
            dst = other.macros[m]
            dst.outcome = src.outcome
            dst.rows = [Slot(s.en, s.addr, s.fused) for s in src.rows]
            dst.ios = [Slot(s.en, s.addr, s.fused) for s in src.ios]
        return other

    # -------------------------------------------------------------------------
    # Fuse load
    # -------------------------------------------------------------------------
    def fuse_load(self, store):
        """Clear the image and load every good entry; return a LoadResult."""
        self.macros = [MacroImage() for _ in range(NUM_MACROS)]
        result = LoadResult()
        used_rows = {}
        used_ios = {}
        for j in range(NUM_ENTRIES):
            raw = store.get_entry(j)
            verdict, reason = check_entry(raw, used_rows, used_ios)
            if verdict == "empty":
                continue
            if verdict == "bad":
                result.bad.append((j, reason))
                if result.first_bad is None:
                    result.first_bad = j
                continue
            fields = decode_entry(raw)
            macro = fields["macro"]
            kind = fields["kind"]
            self.macros[macro].place(kind, fields["addr"], fused=True)
            counter = used_rows if kind == KIND_ROW else used_ios
            counter[macro] = counter.get(macro, 0) + 1
        self.valid = True
        return result

    # -------------------------------------------------------------------------
    # Soft repair
    # -------------------------------------------------------------------------
    def apply(self, macro, rows=(), ios=(), outcome=RES_REPAIRED):
        """Place a session's new spares into the next free slots."""
        image = self.macros[macro]
        for row in rows:
            image.place(KIND_ROW, row)
        for io in ios:
            image.place(KIND_IO, io)
        image.outcome = outcome

    def free_spares(self, macro):
        image = self.macros[macro]
        return image.free(KIND_ROW), image.free(KIND_IO)

    # -------------------------------------------------------------------------
    # Repair register, chain and window
    # -------------------------------------------------------------------------
    def register(self, macro):
        return repair_register(self.macros[macro])

    def chain(self, group):
        value = 0
        for slot in range(NUM_SLOTS):
            value |= self.register(group * NUM_SLOTS + slot) << (REG_W * slot)
        return value

    def window(self, macro, word):
        image = self.macros[macro]
        slot = image.rows[word] if word < SPARE_ROWS else image.ios[word - SPARE_ROWS]
        value = slot.addr & WIN_ADDR_MASK
        value |= WIN_EN if slot.en else 0
        value |= WIN_FUSED if slot.fused else 0
        value |= (image.outcome & 0x7) << WIN_STATUS_SHIFT
        return value

    def windows(self, macro):
        return [self.window(macro, k) for k in range(SPARE_ROWS + SPARE_IOS)]


def repair_register(image):
    """76-bit repair register of one macro."""
    value = 0
    for k, slot in enumerate(image.rows):
        field_value = (int(slot.en) << 9) | (slot.addr & 0x1FF)
        value |= field_value << (ROW_SLOT_W * k)
    for k, slot in enumerate(image.ios):
        field_value = (int(slot.en) << 8) | (slot.addr & 0xFF)
        value |= field_value << (IO_SLOT_BASE + IO_SLOT_W * k)
    return value


def decode_register(value):
    """(rows, ios) of one repair register, each a list of (en, addr)."""
    rows = []
    for k in range(SPARE_ROWS):
        part = (value >> (ROW_SLOT_W * k)) & 0x3FF
        rows.append((bool(part >> 9), part & 0x1FF))
    ios = []
    for k in range(SPARE_IOS):
        part = (value >> (IO_SLOT_BASE + IO_SLOT_W * k)) & 0x1FF
        ios.append((bool(part >> 8), part & 0xFF))
    return rows, ios


def chain_bits(chain_value):
    """Bits in the order they leave rep_sdi_o: slot 0 bit 0 first."""
    return [(chain_value >> i) & 1 for i in range(CHAIN_W)]


def chain_from_bits(bits):
    value = 0
    for i, bit in enumerate(bits):
        value |= (bit & 1) << i
    return value


def effective_row(image, row):
    """Spare row index serving row, or None; the higher slot wins."""
    chosen = None
    for k, slot in enumerate(image.rows):
        if slot.en and slot.addr == row:
            chosen = k
    return chosen


def effective_io(image, io):
    chosen = None
    for k, slot in enumerate(image.ios):
        if slot.en and slot.addr == io:
            chosen = k
    return chosen


# -----------------------------------------------------------------------------
# Fuse programming
# -----------------------------------------------------------------------------
@dataclass
class ProgramResult:
    error: int = ERR_NONE
    entries: list = field(default_factory=list)
    requests: list = field(default_factory=list)


def pending_slots(image):
    """(macro, kind, slot) of every enabled, unfused slot in programming order."""
    order = []
    for m in range(NUM_MACROS):
        for k, slot in enumerate(image.macros[m].rows):
            if slot.en and not slot.fused:
                order.append((m, KIND_ROW, k))
        for k, slot in enumerate(image.macros[m].ios):
            if slot.en and not slot.fused:
                order.append((m, KIND_IO, k))
    return order


def program_entry(store, index, value):
    """Write one entry in the two documented steps.

    Returns (ok, requests), where requests lists ('body' | 'kind' | 'blow',
    word, data) in the order the documented steps issue them. Body requests
    carry every non-kind bit of the entry that lies in one word.
    """
    requests = []
    body = value & ~KIND_MASK
    for word, bits in sorted(entry_word_masks(index, body).items()):
        requests.append(("body", word, bits))
        store.program(word, bits)
    ok = (store.get_entry(index) & ~KIND_MASK) == body
    if ok:
        kind_bits = entry_word_masks(index, value & KIND_MASK)[kind_word(index)]
        requests.append(("kind", kind_word(index), kind_bits))
        store.program(kind_word(index), kind_bits)
        ok = store.get_entry(index) == value
    if not ok:
        for word, bits in sorted(entry_word_masks(index).items()):
            requests.append(("blow", word, bits))
            store.program(word, bits)
    return ok, requests


def fuse_program(image, store):
    """FUSE_PROGRAM on image and store, both updated in place."""
    result = ProgramResult()
    next_index = store.last_used() + 1
    for macro, kind, k in pending_slots(image):
        slot = image.macros[macro].slots(kind)[k]
        value = encode_entry(kind, macro, slot.addr)
        for attempt in range(2):
            if next_index >= NUM_ENTRIES:
                result.error = ERR_FUSE_FULL
                return result
            index = next_index
            next_index += 1
            ok, requests = program_entry(store, index, value)
            result.entries.append((index, macro, kind, k, ok, value))
            result.requests.extend((index,) + r for r in requests)
            if ok:
                slot.fused = True
                break
            if attempt == 1:
                result.error = ERR_FUSE_VERIFY
                return result
    return result


# -----------------------------------------------------------------------------
# Program request checker
# -----------------------------------------------------------------------------
def check_program_requests(observed, expected_entries, segments=None):
    """Check observed fuse program requests against the expected entries.

    observed is a list of (word, data) in issue order. expected_entries is the
    model's ProgramResult.entries list of (index, macro, kind, slot, ok,
    value). When segments is a list, (entry index, ok, first position, end
    position) of each entry's requests is appended to it. Within an entry the
    body requests may come in any word order and a body request with no bits is accepted, the
    kind bits must come last in a request of their own, and after a mismatch
    the blow requests must cover the whole entry. No request may touch a bit
    outside the entry being written. Returns a list of problem strings.
    """
    problems = []
    position = 0
    for index, macro, kind, k, ok, value in expected_entries:
        full = entry_word_masks(index)
        kind_at = kind_word(index)
        kind_field = entry_word_masks(index, KIND_MASK)[kind_at]
        kind_data = entry_word_masks(index, kind)[kind_at]
        steps = []
        while position < len(observed):
            word, data = observed[position]
            if word not in full or data & ~full[word]:
                break
            steps.append((word, data))
            position += 1
            if ok and word == kind_at and data & kind_field:
                break
            if not ok and _covers(steps, full):
                break
        label = f"entry {index} (macro {macro}, kind {kind}, slot {k})"
        if segments is not None:
            segments.append((index, ok, position - len(steps), position))
        if not steps:
            problems.append(f"{label}: no program request seen")
            continue
        if ok:
            last_word, last_data = steps[-1]
            if last_word != kind_at or last_data != kind_data:
                problems.append(f"{label}: kind bits not programmed last and alone: {steps}")
            if any(d & kind_field for w, d in steps[:-1] if w == kind_at):
                problems.append(f"{label}: kind bits programmed with the body: {steps}")
            wanted = entry_word_masks(index, value)
            if not _covers(steps, wanted):
                problems.append(f"{label}: entry bits missing: {steps}")
            if any(d & ~wanted[w] for w, d in steps):
                problems.append(f"{label}: bits blown that the entry does not hold: {steps}")
        elif not _covers(steps, full):
            problems.append(f"{label}: failed entry not blown in full: {steps}")
    if position != len(observed):
        problems.append(f"unexpected program requests: {observed[position:]}")
    return problems


def _covers(steps, full):
    blown = {}
    for word, data in steps:
        blown[word] = blown.get(word, 0) | data
    return all(blown.get(word, 0) & bits == bits for word, bits in full.items())


# -----------------------------------------------------------------------------
# Self-check on hand-made cases
# -----------------------------------------------------------------------------
def _selfcheck():
    # Entry of the design review: macro 6, row 37
    value = encode_entry(KIND_ROW, 6, 37)
    bits = [b for b in range(ENTRY_W) if (value >> b) & 1]
    assert bits == [0, 3, 4, 10, 12, 15, 19], bits
    assert check_entry(value) == ("good", None)
    assert decode_entry(value) == {"kind": 1, "macro": 6, "addr": 37, "parity": 1}

    # Every kind of bad entry
    assert check_entry(0) == ("empty", None)
    assert check_entry(1 << 5)[0] == "bad"
    assert check_entry(value ^ (1 << 19)) == ("bad", "parity")
    assert check_entry(encode_entry(KIND_INVALID, 6, 37)) == ("bad", "kind 3")
    assert check_entry(encode_entry(KIND_EMPTY, 6, 37)) == ("bad", "kind 0 with bits set")
    assert check_entry(encode_entry(KIND_ROW, 136, 1)) == ("bad", "macro out of range")
    assert check_entry(encode_entry(KIND_ROW, 135, 511)) == ("good", None)
    assert check_entry(encode_entry(KIND_ROW, 127, 256)) == ("bad", "address out of range")
    assert check_entry(encode_entry(KIND_ROW, 127, 255)) == ("good", None)
    assert check_entry(encode_entry(KIND_IO, 127, 144)) == ("bad", "address out of range")
    assert check_entry(encode_entry(KIND_IO, 127, 143)) == ("good", None)
    assert check_entry(encode_entry(KIND_IO, 128, 72)) == ("bad", "address out of range")
    assert check_entry(encode_entry(KIND_IO, 128, 71)) == ("good", None)
    assert check_entry(value, {6: 4}, {}) == ("bad", "no free row slot")
    for kind in (KIND_ROW, KIND_IO):
        for macro in (0, 77, 135):
            for addr in (0, 1, 70):
                raw = encode_entry(kind, macro, addr)
                assert ones(raw) % 2 == 1

    # Entry placement in the store
    assert NUM_ENTRIES == 204
    assert entry_bits(0) == [(0, 0, 20)]
    assert entry_bits(1) == [(0, 20, 12), (1, 0, 8)]
    assert entry_bits(203) == [(126, 28, 4), (127, 0, 16)]
    assert straddles(1) and not straddles(0) and not straddles(2)
    for j in range(NUM_ENTRIES):
        masks = entry_word_masks(j, KIND_MASK)
        assert list(b for b in masks.values() if b) == [masks[kind_word(j)]]
    store = FuseStore()
    store.put_entry(1, 0xABCDE)
    assert store.words[0] == 0xCDE << 20 and store.words[1] == 0xAB
    assert store.get_entry(1) == 0xABCDE and store.get_entry(0) == 0
    assert store.last_used() == 1

    # Load with slot order, fused flags and first bad index
    entries = [
        encode_entry(KIND_ROW, 40, 17),
        encode_entry(KIND_ROW, 40, 99),
        encode_entry(KIND_IO, 40, 5),
        encode_entry(KIND_INVALID, 3, 3),
        encode_entry(KIND_ROW, 130, 300),
        0,
        encode_entry(KIND_ROW, 40, 17),
    ]
    store = store_from_entries(entries)
    image = RepairImage()
    result = image.fuse_load(store)
    assert result.first_bad == 3 and result.error == ERR_FUSE_ENTRY
    assert [(s.en, s.addr, s.fused) for s in image.macros[40].rows] == [
        (True, 17, True), (True, 99, True), (True, 17, True), (False, 0, False)]
    assert image.macros[40].ios[0].addr == 5 and image.macros[40].ios[0].fused
    assert image.macros[130].rows[0].addr == 300
    assert image.free_spares(40) == (1, 3)
    assert effective_row(image.macros[40], 17) == 2

    # A second load rebuilds the same image
    before = [image.windows(m) for m in range(NUM_MACROS)]
    image.apply(40, rows=[200])
    image.fuse_load(store)
    assert [image.windows(m) for m in range(NUM_MACROS)] == before

    # More entries than a macro's spares
    store = store_from_entries([encode_entry(KIND_IO, 9, i) for i in range(6)])
    image = RepairImage()
    result = image.fuse_load(store)
    assert result.first_bad == 4 and [j for j, _ in result.bad] == [4, 5]

    # Register and chain order
    image = RepairImage()
    image.macros[0].rows[0] = Slot(True, 0x1AB)
    image.macros[0].ios[3] = Slot(True, 0x5C)
    reg = image.register(0)
    assert reg & 0x3FF == 0x200 | 0x1AB
    assert (reg >> (40 + 27)) & 0x1FF == 0x100 | 0x5C
    assert reg >> 75 == 1 and reg < (1 << REG_W)
    assert decode_register(reg)[0][0] == (True, 0x1AB)
    assert decode_register(reg)[1][3] == (True, 0x5C)
    image.macros[7].rows[3] = Slot(True, 1)
    chain = image.chain(0)
    bits = chain_bits(chain)
    assert bits[0] == 1 and bits[9] == 1 and bits[75] == 1
    assert bits[7 * REG_W + 30] == 1 and bits[7 * REG_W + 39] == 1
    assert chain_from_bits(bits) == chain

    # Programming: order, kind bits last, fused flags, reload
    image = RepairImage()
    image.valid = True
    image.apply(5, rows=[10], ios=[3])
    image.apply(2, rows=[7, 8])
    store = FuseStore()
    store.put_entry(0, encode_entry(KIND_ROW, 2, 1))
    image.macros[2].rows[0] = Slot(True, 1, True)
    image.macros[2].rows[1] = Slot(True, 7)
    image.macros[2].rows[2] = Slot(True, 8)
    result = fuse_program(image, store)
    assert result.error == ERR_NONE
    assert [(e[0], e[1], e[2], e[3]) for e in result.entries] == [
        (1, 2, KIND_ROW, 1), (2, 2, KIND_ROW, 2), (3, 5, KIND_ROW, 0), (4, 5, KIND_IO, 0)]
    kinds = [r for r in result.requests if r[0] == 1]
    assert [r[1] for r in kinds] == ["body", "body", "kind"]
    assert kinds[-1][2:] == (0, 1 << 20)
    reloaded = RepairImage()
    assert reloaded.fuse_load(store).error == ERR_NONE
    for m in (2, 5):
        for k in range(8):
            got = reloaded.window(m, k) & ~(0x7 << WIN_STATUS_SHIFT)
            want = image.window(m, k) & ~(0x7 << WIN_STATUS_SHIFT)
            assert got == want, (m, k, hex(got), hex(want))
    observed = [(r[2], r[3]) for r in result.requests]
    assert check_program_requests(observed, result.entries) == []
    swapped = list(observed)
    swapped[1], swapped[2] = swapped[2], swapped[1]
    assert check_program_requests(swapped, result.entries) != []

    # Refused bits: the entry is blown to kind 3 and the slot retried
    image = RepairImage()
    image.valid = True
    image.apply(6, rows=[37])
    store = FuseStore()
    store.refuse_entry_bits(0, (1 << 3) | (1 << 4))
    result = fuse_program(image, store)
    assert result.error == ERR_NONE
    assert [(e[0], e[4]) for e in result.entries] == [(0, False), (1, True)]
    assert store.get_entry(0) == ENTRY_MASK & ~((1 << 3) | (1 << 4))
    assert check_entry(store.get_entry(0))[0] == "bad"
    assert image.macros[6].rows[0].fused
    reloaded = RepairImage()
    load = reloaded.fuse_load(store)
    assert load.first_bad == 0
    assert reloaded.macros[6].rows[0] == Slot(True, 37, True)
    assert reloaded.macros[6].rows[1] == Slot()
    assert reloaded.macros[0].rows[0] == Slot()
    observed = [(r[2], r[3]) for r in result.requests]
    assert check_program_requests(observed, result.entries) == []

    # Second mismatch stops with FUSE_VERIFY, later slots stay unfused
    image = RepairImage()
    image.valid = True
    image.apply(6, rows=[37, 38])
    store = FuseStore()
    store.refuse_entry_bits(0, 1 << 12)
    store.refuse_entry_bits(1, 1 << 12)
    result = fuse_program(image, store)
    assert result.error == ERR_FUSE_VERIFY
    assert not image.macros[6].rows[0].fused and not image.macros[6].rows[1].fused

    # Refused kind bit: body passes, kind read-back fails
    image = RepairImage()
    image.valid = True
    image.apply(1, ios=[9])
    store = FuseStore()
    store.refuse_entry_bits(0, 1 << 1)
    result = fuse_program(image, store)
    assert result.error == ERR_NONE and result.entries[0][4] is False
    assert [r[1] for r in result.requests if r[0] == 0][-1] == "blow"

    # Full store
    store = store_from_entries([encode_entry(KIND_ROW, 0, 1)], start=NUM_ENTRIES - 1)
    image = RepairImage()
    image.valid = True
    image.apply(3, rows=[4])
    result = fuse_program(image, store)
    assert result.error == ERR_FUSE_FULL and result.entries == []
    store = store_from_entries([encode_entry(KIND_ROW, 0, 1)], start=NUM_ENTRIES - 2)
    image = RepairImage()
    image.valid = True
    image.apply(3, rows=[4, 5])
    result = fuse_program(image, store)
    assert result.error == ERR_FUSE_FULL
    assert image.macros[3].rows[0].fused and not image.macros[3].rows[1].fused

    # An entry cut short after its body reads as kind 0 with bits set
    store = FuseStore()
    value = encode_entry(KIND_IO, 77, 12)
    for word, bits in entry_word_masks(5, value & ~KIND_MASK).items():
        store.program(word, bits)
    assert check_entry(store.get_entry(5)) == ("bad", "kind 0 with bits set")
    print("repair_model: all self-checks passed")


if __name__ == "__main__":
    _selfcheck()
