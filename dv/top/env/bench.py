"""Cycle loop and port bundles"""

from cocotb.triggers import FallingEdge, ReadOnly

# Bits of the harness handshake vector
FLAG_TX_VALID = 1 << 0
FLAG_CPL_VALID = 1 << 1
FLAG_DLV_VALID = 1 << 2
FLAG_RX_READY = 1 << 3
FLAG_RSP_READY = 1 << 4
FLAG_REQ_READY = 1 << 5
FLAG_IRQ = 1 << 6
FLAG_PULL_CREDIT = 1 << 7


class Drive:
    """A driven signal that is written only when its value changes."""

    def __init__(self, handle, value=0):
        self.handle = handle
        self.value = None
        self.set(value)

    def set(self, value):
        if value != self.value:
            self.handle.value = value
            self.value = value


class Ports:
    """The ports of one transport instance, found by prefix."""

    def __init__(self, dut, prefix):
        self.prefix = prefix

        def sig(name):
            return getattr(dut, prefix + name)

        self.handshakes = sig("handshakes")
        self.req_valid = Drive(sig("req_valid"))
        self.req = Drive(sig("req"))
        self.rsp_valid = Drive(sig("rsp_valid"))
        self.rsp = Drive(sig("rsp"))
        self.dlv_ready = Drive(sig("dlv_ready"))
        self.dlv = sig("dlv")
        self.cpl_ready = Drive(sig("cpl_ready"))
        self.cpl = sig("cpl")
        self.rx_tvalid = Drive(sig("rx_tvalid"))
        self.rx_tdata = Drive(sig("rx_tdata"))
        self.rx_tlast = Drive(sig("rx_tlast"))
        self.rx_tuser = Drive(sig("rx_tuser"))
        self.tx_tready = Drive(sig("tx_tready"))
        self.tx_tdata = sig("tx_tdata")
        self.tx_tlast = sig("tx_tlast")
        self.tx_tuser = sig("tx_tuser")
        self.axil = {name: sig("s_axil_" + name) for name in (
            "awready", "wready", "arready", "bvalid", "rvalid")}
        self.flags = 0

    def sample(self):
        self.flags = self.handshakes.value.to_unsigned()


class CycleLoop:
    """Drives every agent at the falling edge and samples it once the cycle has settled.

    A transfer takes place at the next rising edge exactly when valid and ready are
    both high at the sample point, because nothing is driven between the two.
    """

    def __init__(self, dut):
        self.dut = dut
        self.cycle = 0
        self.agents = []
        self.now_cache = None

    def now_ns(self):
        """NIC time during the current cycle."""
        if self.now_cache is None:
            self.now_cache = self.dut.now_ns.value.to_unsigned()
        return self.now_cache

    async def run(self):
        falling = FallingEdge(self.dut.clk)
        settled = ReadOnly()
        while True:
            await falling
            self.cycle += 1
            self.now_cache = None
            for agent in self.agents:
                agent.drive(self)
            await settled
            for agent in self.agents:
                agent.sample(self)
