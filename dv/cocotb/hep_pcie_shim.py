# =============================================================================
# hep_pcie_shim.py : design's upstream port for cocotbext-pcie's root complex
# =============================================================================

import logging
from collections import deque

import cocotb
from cocotb.queue import Queue
from cocotb.triggers import FallingEdge

from cocotbext.pcie.core.port import SimPort
from cocotbext.pcie.core.tlp import Tlp
from cocotbext.pcie.core.dllp import FcType

BEAT_BYTES = 64
NP_CREDITS = 8
ALL_INFINITE = 0b111111


class HepPcieShim:
    """Beats are driven and sampled at the falling edge of clk, half a cycle
    away from the rising edge at which the design samples its inputs and
    updates its outputs. A beat presented while pcie_rx_ready is high is
    therefore taken at the next rising edge. pcie_tx_ready is held high, so
    every valid TX beat is taken.
    """

    def __init__(self, tb):
        self.tb = tb
        self.log = logging.getLogger("cocotb.hep.shim")

        # Generous posted and non-posted credits, infinite completions
        self.upstream_port = SimPort(fc_init=[[64, 1024, 64, 64, 0, 0]] * 8)
        self.upstream_port.max_link_speed = 4
        self.upstream_port.max_link_width = 16
        self.upstream_port.log = self.log
        self.upstream_port.parent = self
        self.upstream_port.rx_handler = self._from_root

        self.errors = []
        self.sent = {"posted": 0, "non-posted": 0, "completion": 0}
        self.received = []
        self.messages = []
        self.np_credits = NP_CREDITS
        self.np_credits_low = NP_CREDITS
        self.credit_returns = 0

        self._rx_tlps = deque()
        self._to_root = Queue()
        self._rx_beats = []
        self._tx_bytes = None

        tb.pcie_rx_valid.value = 0
        tb.pcie_rx_sop.value = 0
        tb.pcie_rx_eop.value = 0
        tb.pcie_rx_eop_dw.value = 0
        tb.pcie_rx_data.value = 0
        tb.pcie_tx_ready.value = 1
        tb.pcie_tx_ph_limit.value = 0
        tb.pcie_tx_pd_limit.value = 0
        tb.pcie_tx_nph_limit.value = 0
        tb.pcie_tx_npd_limit.value = 0
        tb.pcie_tx_cplh_limit.value = 0
        tb.pcie_tx_cpld_limit.value = 0
        tb.pcie_tx_credit_infinite.value = ALL_INFINITE
        tb.pcie_link_up.value = 0
        tb.pcie_hot_reset.value = 0

        cocotb.start_soon(self._run_stream())
        cocotb.start_soon(self._run_upstream())

    def connect(self, port):
        self.upstream_port.connect(port)

    def error(self, text):
        self.log.error(text)
        self.errors.append(text)

    # -------------------------------------------------------------------------
    # Root complex to design
    # -------------------------------------------------------------------------

    async def _from_root(self, tlp):
        self._rx_tlps.append(tlp)

    def _start_rx_tlp(self):
        tlp = self._rx_tlps.popleft()
        data = bytes(tlp.pack())
        beats = []
        for start in range(0, len(data), BEAT_BYTES):
            chunk = data[start:start + BEAT_BYTES]
            beats.append((int.from_bytes(chunk, "little"), len(chunk) // 4 - 1))
        self._rx_beats = beats

        fc_type = tlp.get_fc_type()
        if fc_type == FcType.NP:
            self.np_credits -= 1
            self.np_credits_low = min(self.np_credits_low, self.np_credits)
            self.sent["non-posted"] += 1
        elif fc_type == FcType.P:
            self.sent["posted"] += 1
        else:
            self.sent["completion"] += 1

        # The design now holds the TLP, so the link credit goes back at once
        tlp.release_fc()

    def _drive_rx(self, ready):
        tb = self.tb
        first = False
        if ready and not self._rx_beats and self._rx_tlps:
            waits_for_credit = self._rx_tlps[0].get_fc_type() == FcType.NP and self.np_credits == 0
            if not waits_for_credit:
                self._start_rx_tlp()
                first = True

        if not ready or not self._rx_beats:
            tb.pcie_rx_valid.value = 0
            tb.pcie_rx_sop.value = 0
            tb.pcie_rx_eop.value = 0
            return

        data, last_dw = self._rx_beats.pop(0)
        tb.pcie_rx_data.value = data
        tb.pcie_rx_sop.value = int(first)
        tb.pcie_rx_eop.value = int(not self._rx_beats)
        tb.pcie_rx_eop_dw.value = last_dw if not self._rx_beats else 15
        tb.pcie_rx_valid.value = 1

    # -------------------------------------------------------------------------
    # Design to root complex
    # -------------------------------------------------------------------------

    def _sample_tx(self):
        tb = self.tb
        valid = int(tb.pcie_tx_valid.value)
        if not valid:
            if self._tx_bytes is not None:
                self.error("idle beat inside a TX TLP")
            return

        sop = int(tb.pcie_tx_sop.value)
        eop = int(tb.pcie_tx_eop.value)
        beat = tb.pcie_tx_data.value.to_unsigned().to_bytes(BEAT_BYTES, "little")

        if sop:
            if self._tx_bytes is not None:
                self.error("TX sop inside a TLP")
            self._tx_bytes = bytearray()
        elif self._tx_bytes is None:
            self.error("TX beat without sop")
            return

        if eop:
            last_dw = int(tb.pcie_tx_eop_dw.value)
            self._tx_bytes.extend(beat[:(last_dw + 1) * 4])
            self._finish_tx(bytes(self._tx_bytes))
            self._tx_bytes = None
        else:
            self._tx_bytes.extend(beat)

    def _finish_tx(self, data):
        # Messages are kept here, because Tlp.unpack of cocotbext-pcie 0.2.16
        # does not decode them and its root complex has no message handler
        if len(data) >= 8 and data[0] & 0x18 == 0x10:
            header_bytes = 16
            payload_bytes = (int.from_bytes(data[2:4], "big") & 0x3FF) * 4 if data[0] & 0x40 else 0
            if len(data) != header_bytes + payload_bytes:
                self.error(f"TX message length differs from its header: {data.hex()}")
            self.messages.append((data[7], int.from_bytes(data[4:6], "big"), data.hex()))
            return

        try:
            tlp = Tlp.unpack(data)
        except Exception as exc:
            self.error(f"TX TLP does not unpack ({exc}): {data.hex()}")
            return
        if len(data) != tlp.get_size() or not tlp.check():
            self.error(f"TX TLP length differs from its header: {data.hex()}")
            return
        if tlp.td or tlp.ep or tlp.tc != 0:
            self.error(f"TX TLP with TD, EP or traffic class set: {tlp!r}")
        self.received.append(tlp)
        self._to_root.put_nowait(tlp)

    async def _run_upstream(self):
        while True:
            tlp = await self._to_root.get()
            await self.upstream_port.send(tlp)

    # -------------------------------------------------------------------------
    # Per-cycle loop
    # -------------------------------------------------------------------------

    async def _run_stream(self):
        tb = self.tb
        while True:
            await FallingEdge(tb.clk)

            if not tb.rst_n.value.is_resolvable or not int(tb.rst_n.value):
                self._rx_beats = []
                self._tx_bytes = None
                self.np_credits = NP_CREDITS
                tb.pcie_rx_valid.value = 0
                continue

            if int(tb.pcie_np_credit_return.value):
                self.credit_returns += 1
                self.np_credits += 1
                if self.np_credits > NP_CREDITS:
                    self.error("NP credit returned beyond the 8 held")
                    self.np_credits = NP_CREDITS

            self._sample_tx()
            self._drive_rx(int(tb.pcie_rx_ready.value))

            if int(tb.mac_tx_tvalid.value):
                self.error("MAC TX beat with no frame received")
