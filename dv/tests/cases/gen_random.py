#!/usr/bin/env python3
# =============================================================================
# gen_random.py
# Seeded random memory-ordering test programs
# =============================================================================

import argparse
import random
import sys
from pathlib import Path

REPO = Path(__file__).resolve().parents[3]
GENERATED_DIR = REPO / "build" / "generated"

DEVICE_BASE = 0x1000_0000
DEVICE_SIZE = 0x1000
AREA_BYTES = 128
WINDOW_BYTES = 64
GROUPS = 80
RUN_LIMIT = 140

# -----------------------------------------------------------------------------
# Registers
# -----------------------------------------------------------------------------

# Fixed roles: s0 RAM area, s1 device window, s2 patch area, s3 checksum,
# s4 loop count, s5 loop offset, s6 atomic address, s7 loop address, t6 link
# for the patch call. Everything else in the pool carries data.
POOL = ["t0", "t1", "t2", "a1", "a2", "a3", "a4", "a5", "a6", "a7",
        "t3", "t4", "t5", "s9", "s10", "s11"]
FP_POOL = ["ft0", "ft1", "ft2", "ft3", "fa0", "fa1", "fa2", "fa3"]
REG_NUMBER = {"t0": 5, "t1": 6, "t2": 7, "a1": 11, "a2": 12, "a3": 13, "a4": 14, "a5": 15,
              "a6": 16, "a7": 17, "t3": 28, "t4": 29, "t5": 30, "s9": 25, "s10": 26, "s11": 27}

LOADS = {(0, True): "lb", (0, False): "lbu", (1, True): "lh", (1, False): "lhu",
         (2, True): "lw", (2, False): "lwu", (3, True): "ld", (3, False): "ld"}
STORES = {0: "sb", 1: "sh", 2: "sw", 3: "sd"}
AMOS = ["amoswap", "amoadd", "amoxor", "amoand", "amoor", "amomin", "amomax", "amominu",
        "amomaxu"]
ORDER_SUFFIX = ["", ".aq", ".rl", ".aqrl"]
FENCES = ["fence", "fence rw, rw", "fence w, w", "fence r, r", "fence r, rw", "fence w, r",
          "fence rw, w", "fence iorw, iorw", "fence o, i", "fence i, o", "fence ow, ir",
          "fence.tso"]
BRANCHES = ["beq", "bne", "blt", "bge", "bltu", "bgeu"]
ALU = ["add", "sub", "xor", "or", "and", "sll", "srl", "sra", "mul", "addw", "subw", "sllw"]


class Generator:
    def __init__(self, seed, groups=GROUPS, run_limit=RUN_LIMIT):
        self.random = random.Random(seed)
        self.seed = seed
        self.groups = groups
        self.run_limit = run_limit
        self.lines = []
        self.labels = 0
        rng = self.random
        self.hot = rng.sample(range(AREA_BYTES // 8), rng.randrange(2, 6))
        self.window = DEVICE_BASE + WINDOW_BYTES * rng.randrange(DEVICE_SIZE // WINDOW_BYTES)
        self.reserved = None

    # Helpers

    def emit(self, text):
        self.lines.append(f"        {text}")

    def label(self, prefix):
        self.labels += 1
        return f".L{prefix}_{self.labels}"

    def reg(self):
        return self.random.choice(POOL)

    def offset(self, size, hot_share=0.7, span=AREA_BYTES):
        rng = self.random
        width = 1 << size
        if rng.random() < hot_share:
            word = 8 * rng.choice(self.hot)
        else:
            word = 8 * rng.randrange(span // 8)
        return word + width * rng.randrange(8 // width)

    def size(self):
        return self.random.choice((0, 1, 2, 3, 3))

    def allowed(self, offset, width):
        """A store between LR and SC must keep off the reserved word, because
        the slave's exclusive monitor loses the reservation on such a
        write while Spike keeps it."""
        if self.reserved is None:
            return True
        return offset // 8 != self.reserved // 8

    # Single accesses

    def store(self, offset=None, size=None, base="s0"):
        size = self.size() if size is None else size
        offset = self.offset(size) if offset is None else offset
        if base == "s0" and not self.allowed(offset, 1 << size):
            offset = (offset + 8 * self.random.randrange(1, AREA_BYTES // 8)) % AREA_BYTES
        self.emit(f"{STORES[size]:6}  {self.reg()}, {offset}({base})")
        return offset, size

    def load(self, offset=None, size=None, base="s0"):
        size = self.size() if size is None else size
        offset = self.offset(size) if offset is None else offset
        signed = self.random.random() < 0.5
        self.emit(f"{LOADS[(size, signed)]:6}  {self.reg()}, {offset}({base})")

    def fp_access(self):
        rng = self.random
        size = rng.choice((2, 3))
        offset = self.offset(size)
        freg = rng.choice(FP_POOL)
        suffix = "w" if size == 2 else "d"
        if rng.random() < 0.5 and self.allowed(offset, 1 << size):
            if rng.random() < 0.5:
                self.emit(f"fmv.d.x {freg}, {self.reg()}")
            self.emit(f"fs{suffix}    {freg}, {offset}(s0)")
        else:
            self.emit(f"fl{suffix}    {freg}, {offset}(s0)")
            if rng.random() < 0.5:
                self.emit(f"fmv.x.d {self.reg()}, {freg}")

    def alu(self):
        rng = self.random
        if rng.random() < 0.3:
            self.emit(f"addi    {self.reg()}, {self.reg()}, {rng.randrange(-2048, 2048)}")
        else:
            self.emit(f"{rng.choice(ALU):6}  {self.reg()}, {self.reg()}, {self.reg()}")

    def constant(self, register=None):
        rng = self.random
        value = rng.choice((rng.getrandbits(64), rng.randrange(-64, 64), rng.getrandbits(16),
                            rng.getrandbits(32) << 32))
        if value >= 1 << 63:
            value -= 1 << 64
        self.emit(f"li      {register or self.reg()}, {value}")

    # Groups

    def group_stores_loads(self):
        for _ in range(self.random.randrange(2, 8)):
            if self.random.random() < 0.55:
                self.store()
            else:
                self.load()

    def group_forward(self):
        """A store and at once a load of the same word: whole, inside or
        partly over the stored bytes."""
        rng = self.random
        offset, size = self.store()
        word = offset - offset % 8
        for _ in range(rng.randrange(1, 3)):
            load_size = self.size()
            width = 1 << load_size
            self.load(word + width * rng.randrange(8 // width), load_size)

    def group_merge(self):
        """Several narrow stores into one word, then loads across them, so a
        load takes bytes from several buffered stores and memory."""
        rng = self.random
        word = 8 * (rng.choice(self.hot) if rng.random() < 0.7 else rng.randrange(AREA_BYTES // 8))
        if not self.allowed(word, 8):
            return
        for _ in range(rng.randrange(2, 6)):
            size = rng.choice((0, 0, 1, 1, 2))
            width = 1 << size
            self.store(word + width * rng.randrange(8 // width), size)
        self.load(word, 3)
        if rng.random() < 0.5:
            self.load(word + 4 * rng.randrange(2), 2)

    def group_device(self):
        """Device stores and loads, often a load of what the last store
        wrote."""
        rng = self.random
        for _ in range(rng.randrange(1, 5)):
            size = self.size()
            width = 1 << size
            offset = width * rng.randrange(WINDOW_BYTES // width)
            if rng.random() < 0.6:
                self.store(offset, size, base="s1")
                if rng.random() < 0.6:
                    load_size = rng.choice((size, 3))
                    load_width = 1 << load_size
                    self.load(offset - offset % load_width, load_size, base="s1")
            else:
                self.load(offset, size, base="s1")

    def atomic_address(self, size, base):
        if base == "s1":
            offset = (1 << size) * self.random.randrange(WINDOW_BYTES >> size)
        else:
            offset = self.offset(size, hot_share=0.8)
            offset -= offset % (1 << size)
        self.emit(f"addi    s6, {base}, {offset}")
        return offset

    def older_stores(self, offset, base):
        """Stores ahead of an atomic, to its own word and to others."""
        rng = self.random
        for _ in range(rng.randrange(0, 4)):
            if rng.random() < 0.5:
                size = self.size()
                width = 1 << size
                self.store(offset - offset % 8 + width * rng.randrange(8 // width), size, base)
            else:
                self.store()

    def group_amo(self, base="s0"):
        rng = self.random
        size = rng.choice((2, 3))
        suffix = "w" if size == 2 else "d"
        offset = self.atomic_address(size, base)
        self.older_stores(offset, base)
        op = rng.choice(AMOS)
        self.emit(f"{op}.{suffix}{rng.choice(ORDER_SUFFIX)} {self.reg()}, {self.reg()}, (s6)")
        if rng.random() < 0.5:
            self.load(offset - offset % 8, 3, base)

    def group_lr_sc(self, base="s0"):
        rng = self.random
        size = rng.choice((2, 3))
        suffix = "w" if size == 2 else "d"
        span = WINDOW_BYTES if base == "s1" else AREA_BYTES
        offset = self.atomic_address(size, base)
        self.older_stores(offset, base)
        kind = rng.random()
        if kind < 0.15:
            # SC with no reservation fails without a bus access
            self.emit(f"sc.{suffix}{rng.choice(ORDER_SUFFIX)} {self.reg()}, {self.reg()}, (s6)")
            return
        self.emit(f"lr.{suffix}{rng.choice(ORDER_SUFFIX)} {self.reg()}, (s6)")
        if base == "s0":
            self.reserved = offset
        for _ in range(rng.randrange(0, 4)):
            choice = rng.random()
            if choice < 0.35:
                self.load()
            elif choice < 0.7:
                self.alu()
            else:
                self.store()
        if kind < 0.3:
            other = (offset + 8 * rng.randrange(1, span // 8)) % span
            self.emit(f"addi    s6, {base}, {other}")
        self.emit(f"sc.{suffix}{rng.choice(ORDER_SUFFIX)} {self.reg()}, {self.reg()}, (s6)")
        self.reserved = None
        if rng.random() < 0.5:
            self.load(offset - offset % 8, 3, base)

    def group_device_atomic(self):
        """An AMO or an LR and SC on the device window, which the block
        handles as a device access."""
        if self.random.random() < 0.6:
            self.group_amo("s1")
        else:
            self.group_lr_sc("s1")

    def group_fence(self):
        rng = self.random
        self.group_stores_loads()
        self.emit(rng.choice(FENCES) if rng.random() < 0.8 else "fence.i")
        if rng.random() < 0.7:
            self.load()

    def group_store_run(self):
        """A run of stores long enough to fill the store buffer. Ascending
        doublewords drain as bursts. Scattered stores drain one beat each
        and, with no load in between, outrun the drain."""
        rng = self.random
        ascending = rng.random() < 0.5
        count = rng.randrange(40, 100) if ascending else rng.randrange(70, 140)
        count = min(count, self.run_limit)
        word = rng.randrange(AREA_BYTES // 8)
        for _ in range(count):
            choice = rng.random()
            if ascending and choice < 0.7:
                self.store(8 * word, 3)
                word = (word + 1) % (AREA_BYTES // 8)
            elif ascending and choice > 0.93:
                self.load()
            else:
                self.store()

    def group_loop(self):
        """A counted loop storing to rotating words and loading behind
        them."""
        rng = self.random
        top = self.label("loop")
        self.emit(f"li      s4, {rng.randrange(4, 40)}")
        self.emit(f"li      s5, {8 * rng.randrange(AREA_BYTES // 8)}")
        self.lines.append(f"{top}:")
        self.emit("add     s7, s0, s5")
        for _ in range(rng.randrange(1, 4)):
            size = self.size()
            width = 1 << size
            self.emit(f"{STORES[size]:6}  {self.reg()}, {width * rng.randrange(8 // width)}(s7)")
        if rng.random() < 0.6:
            self.emit(f"ld      {self.reg()}, 0(s7)")
        if rng.random() < 0.4:
            self.load()
        self.alu()
        self.emit(f"addi    s5, s5, {8 * rng.choice((1, 1, 2, 3))}")
        self.emit(f"andi    s5, s5, {AREA_BYTES - 8}")
        self.emit("addi    s4, s4, -1")
        self.emit(f"bnez    s4, {top}")

    def group_branch(self):
        """A data-dependent branch over a short block."""
        rng = self.random
        skip = self.label("skip")
        self.emit(f"{rng.choice(BRANCHES):6}  {self.reg()}, {self.reg()}, {skip}")
        for _ in range(rng.randrange(1, 5)):
            rng.choice((self.store, self.load, self.alu))()
        self.lines.append(f"{skip}:")

    def group_patch(self):
        """New code written into the patch area, FENCE.I, then a call into
        it. The patch is addi t0, zero, imm followed by jalr zero, 0(t6)."""
        rng = self.random
        immediate = rng.randrange(-2048, 2048) & 0xFFF
        word = immediate << 20 | REG_NUMBER["t0"] << 7 | 0x13
        self.group_stores_loads()
        self.emit(f"li      s8, {word}")
        self.emit("sw      s8, 0(s2)")
        if rng.random() < 0.5:
            self.store()
        self.emit("fence.i")
        self.emit("jalr    t6, 0(s2)")

    def group_alu(self):
        for _ in range(self.random.randrange(1, 4)):
            if self.random.random() < 0.3:
                self.constant()
            else:
                self.alu()

    # Program

    def body(self):
        kinds = [
            (self.group_stores_loads, 14),
            (self.group_forward, 14),
            (self.group_merge, 10),
            (self.group_device, 8),
            (self.group_amo, 9),
            (self.group_lr_sc, 7),
            (self.group_device_atomic, 3),
            (self.group_fence, 6),
            (self.group_store_run, 2),
            (self.group_loop, 3),
            (self.group_branch, 8),
            (self.group_patch, 2),
            (self.group_alu, 6),
            (self.fp_access, 4),
        ]
        functions = [kind for kind, _ in kinds]
        weights = [weight for _, weight in kinds]
        self.group_store_run()
        for _ in range(self.groups):
            self.random.choices(functions, weights)[0]()

    def checksum(self):
        self.emit("li      s3, 0")
        words = [("s0", 8 * index) for index in range(AREA_BYTES // 8)]
        words += [("s1", 8 * index) for index in range(WINDOW_BYTES // 8)]
        for base, offset in words:
            self.emit(f"ld      t0, {offset}({base})")
            self.emit("slli    t1, s3, 7")
            self.emit("srli    s3, s3, 57")
            self.emit("or      s3, s3, t1")
            self.emit("xor     s3, s3, t0")
        self.emit("la      t1, rand_checksum")
        self.emit("sd      s3, 0(t1)")

    def program(self):
        rng = self.random
        self.lines = []
        self.emit(".text")
        self.emit(".globl  main")
        self.lines.append("main:")
        self.emit("la      s0, rand_area")
        self.emit(f"li      s1, {self.window:#x}")
        self.emit("la      s2, rand_patch")
        for register in POOL:
            self.constant(register)
        for freg in FP_POOL[:4]:
            self.emit(f"fmv.d.x {freg}, {rng.choice(POOL)}")
        self.body()
        self.checksum()
        self.emit("li      a0, 0")
        self.emit("ret")
        self.lines.append("")
        self.emit(".align  6")
        self.emit(".option push")
        self.emit(".option norvc")
        self.lines.append("rand_patch:")
        self.emit("addi    t0, zero, 0")
        self.emit("jalr    zero, 0(t6)")
        self.emit(".option pop")
        self.lines.append("")
        self.emit(".data")
        self.emit(".align  6")
        self.lines.append("rand_area:")
        for _ in range(AREA_BYTES // 8):
            self.emit(f".dword  {rng.getrandbits(64):#018x}")
        self.emit(".align  6")
        self.lines.append("rand_checksum:")
        self.emit(".dword  0")
        name = program_name(self.seed, self.groups, self.run_limit)
        header = ["# " + "=" * 77,
                  f"# {name}.S",
                  f"# Generated by gen_random.py, seed {self.seed}",
                  "# " + "=" * 77, ""]
        return "\n".join(header + self.lines) + "\n"


# -----------------------------------------------------------------------------
# Files
# -----------------------------------------------------------------------------


def program_name(seed, groups=GROUPS, run_limit=RUN_LIMIT):
    name = f"rand_{seed}"
    if groups != GROUPS:
        name += f"_g{groups}"
    if run_limit != RUN_LIMIT:
        name += f"_r{run_limit}"
    return name


def write_program(seed, groups=GROUPS, run_limit=RUN_LIMIT, out_dir=None):
    """Writes the program of one seed and returns its name. The file is
    replaced only when its text changes, so its build cache stays valid."""
    folder = Path(out_dir or GENERATED_DIR)
    folder.mkdir(parents=True, exist_ok=True)
    name = program_name(seed, groups, run_limit)
    path = folder / f"{name}.S"
    text = Generator(seed, groups, run_limit).program()
    if not path.is_file() or path.read_text() != text:
        temporary = path.with_suffix(f".tmp{random.getrandbits(32):08x}")
        temporary.write_text(text)
        temporary.replace(path)
    return name


def main():
    parser = argparse.ArgumentParser(description="Write seeded random memory-ordering programs")
    parser.add_argument("seeds", nargs="+", type=int)
    parser.add_argument("--groups", type=int, default=GROUPS, help="random groups after the "
                        "first store run")
    parser.add_argument("--run-limit", type=int, default=RUN_LIMIT, help="longest store run")
    parser.add_argument("--out", help=f"output folder, {GENERATED_DIR} by default")
    args = parser.parse_args()
    for seed in args.seeds:
        name = write_program(seed, args.groups, args.run_limit, args.out)
        print(f"{name}.S")
    return 0


if __name__ == "__main__":
    sys.exit(main())
