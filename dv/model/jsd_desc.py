from dataclasses import dataclass, field

BUDGET_UNBOUNDED = 0xFFFF
BUDGET_LIMIT = 1024
ADDR_LIMIT = 1 << 40
NT_MAX = 8
NR_MAX = 8

# QAM code -> bits per symbol
QAM_BITS = {1: 2, 2: 4, 3: 6, 4: 8, 5: 10, 6: 12}
QAM_ORDER = {code: 1 << bits for code, bits in QAM_BITS.items()}
QAM_CODE = {order: code for code, order in QAM_ORDER.items()}

# reserved bits of every descriptor word
RESERVED_MASK = [
    0xC080_F000,  # [31:30], [23], [15:12]
    0x0000_0000,
    0xFF00_0000,
    0x0000_0000,
    0x0000_0000,
    0x0000_0000,
    0x0000_0000,
    0xFF00_0000,
]


def qam_bits(code):
    return QAM_BITS[code]


def pam_levels(code):
    return 1 << (QAM_BITS[code] // 2)


@dataclass
class Descriptor:
    """One ring descriptor with the field names of the specification.

    ``budget`` is None for the unbounded encoding (0xFFFF) and the raw field
    otherwise, so an illegal value survives a round trip. ``qam`` holds the
    QAM codes of streams 0 upwards; ``decode_descriptor`` returns all eight
    nibbles, and ``to_words`` pads a shorter list with zeros. ``reserved``
    holds the reserved bits of each word in place and is normally all zero.
    Addresses are 40-bit byte addresses.
    """

    nt: int = 1
    nr: int = 1
    out_mode: int = 0
    sigma_mode: int = 0
    irq: int = 0
    lookahead: int = 0
    clip: int = 127
    llr_shift: int = 0
    budget: int | None = None
    sigma2inv: int = 0
    nsc: int = 1
    reuse: int = 1
    qam: list = field(default_factory=lambda: [1])
    h_addr: int = 0
    y_addr: int = 0
    o_addr: int = 0
    reserved: list = field(default_factory=lambda: [0] * 8)

    @property
    def hard(self):
        return self.out_mode == 1

    @property
    def per_sc_sigma(self):
        return self.sigma_mode == 1

    @property
    def stream_qam(self):
        return list(self.qam[:self.nt]) + [0] * max(0, self.nt - len(self.qam))

    @property
    def groups(self):
        return -(-self.nsc // self.reuse) if self.reuse else 0

    @property
    def vector_bits(self):
        return sum(QAM_BITS[code] for code in self.stream_qam)

    @property
    def y_record_bytes(self):
        return 4 * (self.nr + 1) if self.per_sc_sigma else 4 * self.nr

    @property
    def out_record_bytes(self):
        if self.hard:
            return 4 + 4 * ((self.nt + 1) // 2)
        return self.vector_bits

    @property
    def h_bytes(self):
        return 4 * self.nr * self.nt * self.groups

    @property
    def y_bytes(self):
        return self.y_record_bytes * self.nsc

    @property
    def out_bytes(self):
        return self.out_record_bytes * self.nsc

    def to_words(self):
        budget = BUDGET_UNBOUNDED if self.budget is None else self.budget
        qam = list(self.qam) + [0] * (8 - len(self.qam))
        words = [0] * 8
        words[0] = ((self.nt & 0xF) | (self.nr & 0xF) << 4 | (self.out_mode & 1) << 8
                    | (self.sigma_mode & 1) << 9 | (self.irq & 1) << 10 | (self.lookahead & 1) << 11
                    | (self.clip & 0x7F) << 16 | (self.llr_shift & 0x3F) << 24)
        words[1] = (budget & 0xFFFF) | (self.sigma2inv & 0xFFFF) << 16
        words[2] = (self.nsc & 0xFFFF) | (self.reuse & 0xFF) << 16
        for stream, code in enumerate(qam[:8]):
            words[3] |= (code & 0xF) << (4 * stream)
        words[4] = self.h_addr & 0xFFFF_FFFF
        words[5] = self.y_addr & 0xFFFF_FFFF
        words[6] = self.o_addr & 0xFFFF_FFFF
        words[7] = ((self.h_addr >> 32) & 0xFF | ((self.y_addr >> 32) & 0xFF) << 8
                    | ((self.o_addr >> 32) & 0xFF) << 16)
        for index in range(8):
            words[index] |= self.reserved[index] & RESERVED_MASK[index]
        return words

    @classmethod
    def from_text(cls, text):
        """Build a descriptor from a firmware-style line.

        Example: ``job nt=4 nr=4 qam=16 out=llr budget=32 clip=12 nsc=256
        reuse=4 h=0x80000000 y=0x80100000 o=0x80200000 irq=1``. ``qam`` takes
        one order for every stream or a comma list in stream order,
        ``budget=inf`` is unbounded and ``sigma2inv=per_sc`` selects the
        per-subcarrier noise mode. ``lookahead=1`` sets the look-ahead bit.
        """
        desc = cls()
        qam_text = None
        for token in text.split():
            if token == "job" or "=" not in token:
                continue
            key, value = token.split("=", 1)
            if key == "nt":
                desc.nt = int(value, 0)
            elif key == "nr":
                desc.nr = int(value, 0)
            elif key == "qam":
                qam_text = value
            elif key == "out":
                desc.out_mode = {"llr": 0, "hard": 1}[value]
            elif key == "budget":
                desc.budget = None if value == "inf" else int(value, 0)
            elif key == "clip":
                desc.clip = int(value, 0)
            elif key in ("llr_shift", "shift"):
                desc.llr_shift = int(value, 0)
            elif key == "sigma2inv":
                if value == "per_sc":
                    desc.sigma_mode = 1
                else:
                    desc.sigma_mode = 0
                    desc.sigma2inv = int(value, 0)
            elif key == "nsc":
                desc.nsc = int(value, 0)
            elif key == "reuse":
                desc.reuse = int(value, 0)
            elif key == "irq":
                desc.irq = int(value, 0)
            elif key == "lookahead":
                desc.lookahead = {"0": 0, "1": 1}[value]
            elif key in ("h", "h_addr"):
                desc.h_addr = int(value, 0)
            elif key in ("y", "y_addr"):
                desc.y_addr = int(value, 0)
            elif key in ("o", "o_addr"):
                desc.o_addr = int(value, 0)
            else:
                raise ValueError(f"unknown descriptor key {key}")
        if qam_text is None:
            qam_text = "4"
        orders = [int(order) for order in qam_text.split(",")]
        if len(orders) == 1:
            orders = orders * desc.nt
        desc.qam = [QAM_CODE[order] for order in orders]
        return desc


def decode_descriptor(words):
    words = [word & 0xFFFF_FFFF for word in words]
    assert len(words) == 8
    budget = words[1] & 0xFFFF
    return Descriptor(
        nt=words[0] & 0xF,
        nr=(words[0] >> 4) & 0xF,
        out_mode=(words[0] >> 8) & 1,
        sigma_mode=(words[0] >> 9) & 1,
        irq=(words[0] >> 10) & 1,
        lookahead=(words[0] >> 11) & 1,
        clip=(words[0] >> 16) & 0x7F,
        llr_shift=(words[0] >> 24) & 0x3F,
        budget=None if budget == BUDGET_UNBOUNDED else budget,
        sigma2inv=words[1] >> 16,
        nsc=words[2] & 0xFFFF,
        reuse=(words[2] >> 16) & 0xFF,
        qam=[(words[3] >> (4 * stream)) & 0xF for stream in range(8)],
        h_addr=words[4] | (words[7] & 0xFF) << 32,
        y_addr=words[5] | ((words[7] >> 8) & 0xFF) << 32,
        o_addr=words[6] | ((words[7] >> 16) & 0xFF) << 32,
        reserved=[word & mask for word, mask in zip(words, RESERVED_MASK)],
    )


def bad_reasons(words, build="mm"):
    """Every bad-descriptor rule that the descriptor breaks, as short names."""
    desc = decode_descriptor(words)
    qam = list(desc.qam) + [0] * (8 - len(desc.qam))
    reasons = []

    if desc.nt == 0 or desc.nt > NT_MAX:
        reasons.append("nt")
    if desc.nr < desc.nt or desc.nr > NR_MAX:
        reasons.append("nr")
    for stream in range(8):
        if stream < desc.nt and qam[stream] not in QAM_BITS:
            reasons.append(f"qam{stream}")
        if stream >= desc.nt and qam[stream] != 0:
            reasons.append(f"qam{stream}")
    if desc.budget is not None and not desc.nt <= desc.budget <= BUDGET_LIMIT:
        reasons.append("budget")
    if desc.clip == 0:
        reasons.append("clip")
    if desc.nsc == 0:
        reasons.append("nsc")
    if desc.reuse == 0:
        reasons.append("reuse")
    for index, bits in enumerate(desc.reserved):
        if bits:
            reasons.append(f"reserved{index}")

    # region sizes need a well-formed shape
    shape_ok = not any(reason[:2] in ("nt", "nr", "qa") for reason in reasons)
    if build == "mm":
        for name in ("h_addr", "y_addr", "o_addr"):
            if getattr(desc, name) & 0xF:
                reasons.append(f"{name}_align")
        if shape_ok:
            if desc.h_addr + desc.h_bytes > ADDR_LIMIT:
                reasons.append("h_end")
            if desc.y_addr + desc.y_bytes > ADDR_LIMIT:
                reasons.append("y_end")
            if desc.o_addr + desc.out_bytes > ADDR_LIMIT:
                reasons.append("o_end")
    elif build != "stream":
        raise ValueError(f"unknown build {build}")
    return reasons


def is_bad(words, build="mm"):
    return bool(bad_reasons(words, build))
