# =============================================================================
# cocotb_random.py
# Random memory-ordering programs in split and lockstep mode
# =============================================================================

import os
import random

import pyuvm

from dv.tb.env import TbConfig, run_seed
from dv.tests.cases.gen_random import GROUPS, RUN_LIMIT, write_program

from cocotb_lockstep import MODE_DETECT, LockProgram, env_int
from cocotb_programs import SplitPrograms


def program(seed):
    return write_program(seed, env_int("KUN_GROUPS", GROUPS), env_int("KUN_RUN_LIMIT", RUN_LIMIT))


def bus_settings(seed):
    """Backpressure and exclusive monitor drawn from the program seed."""
    rng = random.Random(seed * 7919 + 1)
    stall = round(rng.uniform(0.05, 0.7), 2)
    exclusive = rng.random() < 0.75
    return stall, exclusive


def random_policy(seed):
    """Legal policy registers drawn from the program seed. A quarter of the
    seeds keep the reset values. KUN_POLICY, either "reset" or a list such
    as "STORE_THRESH=4,STORE_AGE=16", replaces the draw."""
    given = os.environ.get("KUN_POLICY")
    if given is not None:
        if given == "reset":
            return {}
        pairs = (item.split("=") for item in given.split(",") if item)
        return {name.strip(): int(value, 0) for name, value in pairs}
    rng = random.Random(seed * 104729 + 3)
    if rng.random() < 0.25:
        return {}
    dist_min = rng.choice((1, 2, 4, 8, 16, 32, 64, 128, 256))
    dist_max = rng.choice([value for value in (1, 2, 8, 64, 256, 1024) if value >= dist_min])
    marks = rng.randrange(1, 9) | rng.randrange(1, 65) << 16
    return {
        "DIST_MIN": dist_min,
        "DIST_MAX": dist_max,
        "STORE_THRESH": rng.randrange(1, 49),
        "STORE_AGE": rng.choice((4, 16, 64, 256, 512)),
        "UTIL_MARKS": marks,
    }


@pyuvm.test()
class RandomSplit(SplitPrograms):
    """Two different random programs, one per core, in split mode."""

    def make_config(self):
        seeds = (env_int("KUN_RAND0", 1), env_int("KUN_RAND1", 2))
        programs = tuple(program(seed) for seed in seeds)
        stall, exclusive = bus_settings(seeds[0])
        return TbConfig(programs=programs, seed=run_seed(),
                        latency=env_int("KUN_LATENCY", 40),
                        stall=float(os.environ.get("KUN_STALL", stall)),
                        exclusive_monitor=exclusive)

    async def body(self):
        self.env.logger.info(f"programs {self.cfg.programs}, stall {self.cfg.stall}, "
                             f"exclusive monitor {self.cfg.exclusive_monitor}")
        await super().body()


@pyuvm.test()
class RandomLock(LockProgram):
    """One random program on both cores in mode 1, with random legal policy
    registers."""

    def make_config(self):
        seed = env_int("KUN_RAND", 1)
        name = os.environ.get("KUN_PROG") or program(seed)
        stall, exclusive = bus_settings(seed)
        self.policy = random_policy(seed)
        return TbConfig(programs=(name, name), seed=run_seed(),
                        latency=env_int("KUN_LATENCY", 40),
                        stall=float(os.environ.get("KUN_STALL", stall)),
                        exclusive_monitor=exclusive, mode=MODE_DETECT)

    async def body(self):
        self.env.logger.info(f"program {self.cfg.programs[0]}, skew {self.skew}, stall "
                             f"{self.cfg.stall}, exclusive monitor {self.cfg.exclusive_monitor}, "
                             f"policy {self.policy or 'reset values'}")
        await super().body()
