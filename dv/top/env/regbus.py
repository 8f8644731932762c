"""Register access over AXI4-Lite"""

import logging

from cocotbext.axi import AxiLiteBus, AxiLiteMaster, AxiResp

from model import registers as reg

OKAY = AxiResp.OKAY
SLVERR = AxiResp.SLVERR

# Congestion set-up: 128 packets in UQ8.16, delay targets of 10 us in 8 ns units
DEFAULT_CWND = 128 << 16
DEFAULT_TARGET = 1250


def initial_psn_registers():
    return (reg.CMD_SEND_PSN, reg.CMD_SEND_REQ_PSN, reg.CMD_RECV_PSN, reg.CMD_RECV_REQ_PSN)


class RegisterBus:
    def __init__(self, dut, prefix, log):
        self.log = log
        self.name = prefix.rstrip("_")
        bus = AxiLiteBus.from_prefix(dut, prefix + "s_axil")

        # Silence the per-access log of the master
        for channel in (bus.write.aw, bus.read.ar):
            logging.getLogger(f"cocotb.{channel._entity._name}.{channel._name}").setLevel(logging.WARNING)
        self.master = AxiLiteMaster(bus, dut.clk, dut.rst_n, reset_active_level=False)
        self.staged = {}

    # Plain accesses

    async def read(self, address):
        response = await self.master.read(address, 4)
        return int.from_bytes(response.data, "little"), response.resp

    async def read_byte(self, address):
        response = await self.master.read(address, 1)
        return response.data[0], response.resp

    async def write(self, address, value):
        response = await self.master.write(address, value.to_bytes(4, "little"))
        return response.resp

    async def write_bytes(self, address, data):
        response = await self.master.write(address, bytes(data))
        return response.resp

    async def read_ok(self, address):
        value, resp = await self.read(address)
        assert resp == OKAY, f"{self.name}: read of {address:#06x} returned {resp}"
        return value

    async def write_ok(self, address, value):
        resp = await self.write(address, value)
        assert resp == OKAY, f"{self.name}: write of {address:#06x} returned {resp}"

    # Connection commands

    async def stage(self, address, value):
        """Write a staging register unless it already holds the value."""
        if self.staged.get(address) != value:
            await self.write_ok(address, value)
            self.staged[address] = value

    def forget_staging(self):
        self.staged = {}

    async def command(self, opcode, conn):
        """Write COMMAND and wait until BUSY clears; returns the response and COMMAND."""
        resp = await self.write(reg.COMMAND, opcode | (conn << 16))
        for _ in range(1000):
            value = await self.read_ok(reg.COMMAND)
            if not value & reg.COMMAND_BUSY:
                return resp, value
        raise AssertionError(f"{self.name}: COMMAND stays BUSY")

    async def set_up(self, conn, peer, ordered, cwnd=DEFAULT_CWND, fabric=DEFAULT_TARGET,
                     endpoint=DEFAULT_TARGET, initial=None):
        """Set a connection up; initial gives its (send, send request, receive, receive request)
        PSNs, else every window starts at PSN 0."""
        await self.stage(reg.CMD_PEER, peer)
        await self.stage(reg.CMD_FLAGS, 1 if ordered else 0)
        await self.stage(reg.CMD_CWND, cwnd)
        await self.stage(reg.CMD_FABRIC_TARGET, fabric)
        await self.stage(reg.CMD_ENDPOINT_TARGET, endpoint)

        # Stage the initial PSNs only when they differ from zero, because they keep their values
        # between commands
        if initial is not None or any(self.staged.get(a) for a in initial_psn_registers()):
            for address, value in zip(initial_psn_registers(), initial or (0, 0, 0, 0)):
                await self.stage(address, value)
        resp, value = await self.command(reg.OPCODE_SETUP, conn)
        assert resp == OKAY, f"{self.name}: set-up of connection {conn} returned {resp}"
        assert not value & reg.COMMAND_ERROR, f"{self.name}: set-up of {conn} set ERROR"

    async def read_connection(self, conn):
        resp, _ = await self.command(reg.OPCODE_READ, conn)
        assert resp == OKAY, f"{self.name}: read command for {conn} returned {resp}"
        ctl = await self.read_ok(reg.RES_CTL)
        result = {
            "state": ctl & 3,
            "ordered": ctl >> 4 & 1,
            "generation": ctl >> 8 & 0xFF,
            "peer": ctl >> 16,
            "ctl": ctl,
        }
        for name, address in (("next_psn", reg.RES_NEXT_PSN), ("next_req_psn", reg.RES_NEXT_REQ_PSN),
                              ("peer_rcv_base", reg.RES_PEER_RCV_BASE),
                              ("peer_ack_base", reg.RES_PEER_ACK_BASE),
                              ("peer_req_base", reg.RES_PEER_REQ_BASE),
                              ("rcv_base", reg.RES_RCV_BASE), ("ack_base", reg.RES_ACK_BASE),
                              ("req_base", reg.RES_REQ_BASE)):
            result[name] = await self.read_ok(address)
        return result

    async def tear_down(self, conn):
        resp, value = await self.command(reg.OPCODE_TEARDOWN, conn)
        assert resp == OKAY, f"{self.name}: teardown of {conn} returned {resp}"
        return value

    # Status

    async def levels(self):
        return (await self.read_ok(reg.DESC_LEVEL), await self.read_ok(reg.ITT_LEVEL),
                await self.read_ok(reg.TTT_LEVEL))

    async def counters(self):
        return [await self.read_ok(reg.counter_address(i)) for i in range(reg.NUM_COUNTERS)]

    async def error_queue(self):
        """Pop every error-queue entry and return them as (code, conn, psn, rsn, stamp)."""
        entries = []
        count = await self.read_ok(reg.ERRQ_COUNT)
        for _ in range(count):
            words = [await self.read_ok(reg.ERRQ_DATA0 + 4 * i) for i in range(4)]
            entries.append((words[0] & 0xF, words[0] >> 16 & 0x7FF, words[1], words[2], words[3]))
            await self.write_ok(reg.ERRQ_POP, 0)
        return entries
