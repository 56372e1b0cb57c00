# =============================================================================
# sram_model.py
# Cycle model of the power-managed one-port RAM
# =============================================================================

PWR_OFF = 0
PWR_RETENTION = 1
PWR_ACTIVE = 2


class SramModel:
    """Power state, contents and read data of kun_sram, one edge at a time.

    With keep_when_off set, contents survive the off state, as on the macro
    path. Otherwise every word reads as all ones after the RAM has been off.
    Words never written on the macro path are unknown and read as None.
    """

    def __init__(self, words, width, wake_ret, wake_off, keep_when_off):
        self.words = words
        self.garbage = (1 << width) - 1
        self.wake = {PWR_OFF: wake_off, PWR_RETENTION: wake_ret}
        self.keep_when_off = keep_when_off
        self.memory = {}
        self.rdata = None
        self.reset()

    def reset(self):
        self.state = PWR_OFF
        self.supply = PWR_OFF
        self.count = 0

    def access_err(self, req):
        return bool(req) and self.state != PWR_ACTIVE

    def step(self, pwr_req, req=False, we=False, addr=0, wdata=0):
        """Advance one rising edge with the given inputs."""
        active = self.state == PWR_ACTIVE
        if self.state == PWR_OFF and not self.keep_when_off:
            self.memory = {address: self.garbage for address in range(self.words)}
        elif req and we and active:
            self.memory[addr] = wdata
        if req and not we:
            self.rdata = self.memory.get(addr) if active else self.garbage

        if pwr_req < self.state:
            self.state = pwr_req
            self.count = 0
        elif pwr_req > self.state:
            if self.count == self.wake[self.state] - 1:
                self.state += 1
                self.count = 0
            else:
                self.count += 1
        else:
            self.count = 0
        # The supply leads each wake step by the whole wake
        self.supply = self.state + 1 if pwr_req > self.state else self.state

    def reset_edge(self):
        """A rising edge while reset is asserted."""
        if self.state == PWR_OFF and not self.keep_when_off:
            self.memory = {address: self.garbage for address in range(self.words)}
