# =============================================================================
# apb.py
# APB4 register driver with named register helpers
# =============================================================================

from cocotb.handle import Immediate
from cocotb.triggers import Lock, RisingEdge
from cocotbext.apb import ApbBus

from .ref_model import REG_BY_NAME

SIGNALS = {
    "psel": "psel_i",
    "penable": "penable_i",
    "pwrite": "pwrite_i",
    "paddr": "paddr_i",
    "pwdata": "pwdata_i",
    "pready": "pready_o",
    "prdata": "prdata_o",
}
OPTIONAL = {
    "pstrb": "pstrb_i",
    "pprot": "pprot_i",
    "pslverr": "pslverr_o",
}


class ApbTimeout(Exception):
    pass


class ApbDriver:
    """APB4 master on s_apb_*.

    A transfer starts with its setup phase in the cycle after the call's
    current clock edge, so a call made right after an edge issues at once.
    Each transfer returns the read data, PSLVERR and the number of access
    cycles with PREADY low.
    """

    def __init__(self, dut, clock, prefix="s_apb", timeout=64):
        self.bus = ApbBus(dut, prefix, signals=SIGNALS, optional_signals=OPTIONAL,
                          case_insensitive=False)
        self.clock = clock
        self.timeout = timeout
        self.lock = Lock()
        self.log = []
        self.idle(immediate=True)

    def idle(self, immediate=False):
        bus = self.bus
        for handle in (bus.psel, bus.penable, bus.pwrite, bus.paddr, bus.pwdata, bus.pstrb,
                       bus.pprot):
            handle.value = Immediate(0) if immediate else 0

    async def transfer(self, addr, write=False, data=0, strb=0xF):
        async with self.lock:
            bus = self.bus
            bus.psel.value = 1
            bus.penable.value = 0
            bus.pwrite.value = int(write)
            bus.paddr.value = addr
            bus.pwdata.value = data if write else 0
            bus.pstrb.value = strb if write else 0
            await RisingEdge(self.clock)
            bus.penable.value = 1
            waits = 0
            while True:
                await RisingEdge(self.clock)
                if bus.pready.value:
                    break
                waits += 1
                if waits >= self.timeout:
                    self.idle()
                    raise ApbTimeout(f"PREADY low for {waits} cycles at {addr:#05x}")
            rdata = int(bus.prdata.value)
            slverr = bool(bus.pslverr.value)
            self.idle()
            self.log.append((addr, write, data, strb, rdata, slverr, waits))
            return rdata, slverr, waits

    async def read(self, addr):
        rdata, slverr, _ = await self.transfer(addr)
        return rdata, slverr

    async def write(self, addr, data, strb=0xF):
        _, slverr, _ = await self.transfer(addr, True, data, strb)
        return slverr

    # Register helpers by name

    async def read_reg(self, name):
        value, slverr = await self.read(REG_BY_NAME[name].offset)
        if slverr:
            raise AssertionError(f"PSLVERR on read of {name}")
        return value

    async def write_reg(self, name, value, strb=0xF):
        if await self.write(REG_BY_NAME[name].offset, value, strb):
            raise AssertionError(f"PSLVERR on write of {name} = {value:#x}")

    async def write_pc(self, prefix, pc):
        await self.write_reg(f"{prefix}_LO", pc & 0xFFFF_FFFF)
        await self.write_reg(f"{prefix}_HI", pc >> 32)
