# =============================================================================
# test_hep_pcie.py : enumeration, SR-IOV and MSI-X through cocotbext-pcie
# =============================================================================

import cocotb
from cocotb.triggers import ClockCycles, RisingEdge

from cocotbext.pcie.core import RootComplex
from cocotbext.pcie.core.caps import PciCapId, PciExtCapId
from cocotbext.pcie.core.tlp import CplStatus, Tlp, TlpType
from cocotbext.pcie.core.utils import PcieId

from hep_pcie_shim import HepPcieShim

# =============================================================================
# Expected values
# =============================================================================

VENDOR_ID    = 0xABCD
PF_DEVICE_ID = 0x0100
VF_DEVICE_ID = 0x0101
CLASS_CODE   = 0x020000
REVISION     = 0x01

PF_BAR0_SIZE = 1 << 20
VF_BAR0_SIZE = 8 << 10
TOTAL_VFS    = 64
QUEUE_PAIRS  = 128

PCIE_CAP   = 0x40
MSIX_CAP   = 0x80
AER_CAP    = 0x100
ARI_CAP    = 0x148
SRIOV_CAP  = 0x150
VF_ARI_CAP = 0x100

PF_MSIX_VECTORS = 32
PF_MSIX_TABLE   = 0xF0000
PF_MSIX_PBA     = 0xF8000
VF_MSIX_VECTORS = 8
VF_MSIX_TABLE   = 0x1000
VF_MSIX_PBA     = 0x1800

HEP_ID = 0x48455001

# SR-IOV capability registers
SRIOV_CTRL       = 0x08
SRIOV_INITIAL    = 0x0C
SRIOV_TOTAL      = 0x0E
SRIOV_NUM_VFS    = 0x10
SRIOV_OFFSET     = 0x14
SRIOV_STRIDE     = 0x16
SRIOV_VF_DEVICE  = 0x1A
SRIOV_PAGE_SIZES = 0x1C
SRIOV_VF_BAR0    = 0x24

VF_ENABLE = 1 << 0
VF_MSE    = 1 << 3
ARI_HIER  = 1 << 4

# Root complex side
CONFIG_TIMEOUT_NS = 20000
TEST_TIMEOUT_US   = 4000


# =============================================================================
# Bench
# =============================================================================

class Bench:
    def __init__(self, dut):
        self.dut = dut
        self.shim = HepPcieShim(dut)
        self.rc = RootComplex()
        self.root_port = self.rc.make_port()
        self.root_port.connect(self.shim)
        self.failures = []

    async def reset(self):
        dut = self.dut
        dut.rst_n.value = 0
        dut.pcie_link_up.value = 0
        await ClockCycles(dut.clk, 16)
        dut.rst_n.value = 1
        await ClockCycles(dut.clk, 4)
        dut.pcie_link_up.value = 1
        for _ in range(64):
            await RisingEdge(dut.clk)
            if int(dut.pcie_rx_ready.value):
                return
        raise AssertionError("pcie_rx_ready not high 64 cycles after reset")

    def check(self, condition, text):
        if condition:
            self.dut._log.info("ok: %s", text)
        else:
            self.dut._log.error("FAILED: %s", text)
            self.failures.append(text)

    def check_equal(self, seen, expected, text):
        self.check(seen == expected, f"{text}: seen {seen:#x}, expected {expected:#x}"
                   if isinstance(seen, int) and isinstance(expected, int)
                   else f"{text}: seen {seen}, expected {expected}")

    async def finish(self):
        await ClockCycles(self.dut.clk, 64)
        shim = self.shim
        self.check_equal(shim.credit_returns, shim.sent["non-posted"],
                         "NP credits returned for the non-posted requests sent")

        for text in self.shim.errors:
            self.failures.append(f"stream: {text}")

        # Nothing is set up that issues requests, and error reporting is off
        requests = [tlp for tlp in self.shim.received if not tlp.is_completion()]
        self.check(not requests, f"no request TLP from the design, seen {len(requests)}"
                   + (f", first {requests[0]!r}" if requests else ""))
        messages = self.shim.messages
        self.check(not messages, f"no message TLP from the design, seen {len(messages)}"
                   + (f", first code {messages[0][0]:#04x} requester {messages[0][1]:#06x}"
                      if messages else ""))

        self.dut._log.info("TLPs to the design: %s, credit returns %d, TLPs from it %d",
                           self.shim.sent, self.shim.credit_returns, len(self.shim.received))
        if self.failures:
            raise AssertionError(f"{len(self.failures)} checks failed:\n  " +
                                 "\n  ".join(self.failures))

    async def enumerate(self):
        await self.rc.enumerate(timeout=CONFIG_TIMEOUT_NS, timeout_unit="ns")
        self.pf_id = PcieId(self.root_port.sec_bus_num, 0, 0)
        self.pf = self.rc.find_device(self.pf_id)
        if self.pf is None:
            raise AssertionError(f"no function found at {self.pf_id}")

    # -------------------------------------------------------------------------
    # Requests that report the completion status
    # -------------------------------------------------------------------------

    async def status_request(self, request):
        # A UR from the root complex model itself would look the same, so the
        # request and its completion must both pass through the shim
        sent = self.shim.sent["non-posted"]
        received = len(self.shim.received)
        completions = await self.rc.perform_nonposted_operation(request, CONFIG_TIMEOUT_NS, "ns")
        self.check(self.shim.sent["non-posted"] == sent + 1 and len(self.shim.received) == received + 1,
                   f"{request.fmt_type.name} to {request.completer_id} {request.address:#x} "
                   f"answered by the design")
        return completions[0] if completions else None

    async def config_read(self, dev_id, addr):
        request = Tlp()
        request.fmt_type = TlpType.CFG_READ_1
        request.requester_id = PcieId(0, 0, 0)
        request.completer_id = dev_id
        request.set_addr_be(addr, 4)
        completion = await self.status_request(request)
        if completion is None:
            return None, None
        if completion.status != CplStatus.SC:
            return completion.status, None
        return completion.status, int.from_bytes(completion.get_data()[:4], "little")

    async def mem_read_status(self, addr):
        request = Tlp()
        request.fmt_type = TlpType.MEM_READ_64 if addr >> 32 else TlpType.MEM_READ
        request.requester_id = self.rc.pcie_id
        request.set_addr_be(addr, 4)
        completion = await self.status_request(request)
        return None if completion is None else completion.status

    def vf_id(self, index):
        routing_id = int(self.pf_id) + index
        return PcieId.from_int(routing_id)

    # -------------------------------------------------------------------------
    # Host memory window for the VF BAR aperture
    # -------------------------------------------------------------------------

    async def open_vf_window(self, size):
        base = self.rc.mem_limit
        end = base + max(size, 1 << 20)

        # Root port window, through its own configuration space
        port = self.rc.find_device(self.root_port.pcie_id)
        window = await port.config_read_dword(0x20)
        limit = ((end - 1) >> 16) & 0xFFF0
        await port.config_write_dword(0x20, (window & 0xFFFF) | (limit << 16))

        # The host bridge has no configuration path for its window, so the
        # model's limit is moved as its own enumeration does
        self.rc.mem_limit = end
        self.rc.upstream_bridge.mem_limit = end - 1
        return base


# =============================================================================
# Tests
# =============================================================================

@cocotb.test(timeout_time=TEST_TIMEOUT_US, timeout_unit="us")
async def pf_enumeration(dut):
    bench = Bench(dut)
    await bench.reset()
    await bench.enumerate()
    pf = bench.pf

    # Identity
    bench.check_equal(pf.vendor_id, VENDOR_ID, "PF Vendor ID")
    bench.check_equal(pf.device_id, PF_DEVICE_ID, "PF Device ID")
    bench.check_equal(pf.subsystem_vendor_id, VENDOR_ID, "PF Subsystem Vendor ID")
    bench.check_equal(pf.subsystem_id, PF_DEVICE_ID, "PF Subsystem ID")
    bench.check_equal(pf.class_code, CLASS_CODE, "PF class code")
    bench.check_equal(pf.revision_id, REVISION, "PF revision")
    bench.check_equal(pf.header_type, 0, "PF header type")
    bench.check(not pf.multifunction, "PF is a single-function device")
    bench.check_equal(await pf.config_read_byte(0x3D), 0, "PF Interrupt Pin (no INTx)")

    # BARs
    bench.check_equal(pf.bar_size[0], PF_BAR0_SIZE, "PF BAR0 size")
    bench.check_equal(pf.bar_raw[0] & 0xF, 0x4, "PF BAR0 type (64-bit, non-prefetchable)")
    for bar in range(2, 6):
        bench.check_equal(await pf.config_read_dword(0x10 + bar * 4), 0, f"PF BAR{bar}")
    bench.check(pf.bar_addr[0] is not None, "PF BAR0 assigned")

    # Capabilities
    bench.check_equal(await pf.config_read_byte(0x34), PCIE_CAP, "PF capability pointer")
    bench.check_equal(pf.capabilities, [(PciCapId.EXP, PCIE_CAP), (PciCapId.MSIX, MSIX_CAP)],
                      "PF capability list")
    bench.check_equal(pf.ext_capabilities,
                      [(PciExtCapId.AER, AER_CAP), (PciExtCapId.ARI, ARI_CAP),
                       (PciExtCapId.SRIOV, SRIOV_CAP)],
                      "PF extended capability list")
    pcie_caps = await pf.config_read_word(PCIE_CAP + 2)
    bench.check_equal(pcie_caps & 0xF, 2, "PCIe capability version")
    bench.check_equal((pcie_caps >> 4) & 0xF, 0, "PCIe device type (endpoint)")
    device_caps = await pf.config_read_dword(PCIE_CAP + 4)
    bench.check_equal(device_caps & 0x7, 1, "Max_Payload_Size supported (256 bytes)")
    bench.check(device_caps & (1 << 28), "FLR capable")
    link_caps = await pf.config_read_dword(PCIE_CAP + 0x0C)
    bench.check_equal(link_caps & 0xF, 4, "link speed (16 GT/s)")
    bench.check_equal((link_caps >> 4) & 0x3F, 16, "link width (x16)")
    aer_header = await pf.config_read_dword(AER_CAP)
    bench.check_equal((aer_header >> 16) & 0xF, 2, "AER version")
    ari_caps = await pf.config_read_word(ARI_CAP + 4)
    bench.check_equal((ari_caps >> 8) & 0xFF, 0, "ARI Next Function Number")

    # Registers through BAR0
    await pf.enable_device()
    await pf.set_master()
    window = pf.bar_window[0]
    bench.check_equal(await window.read_dword(0x000), HEP_ID, "HEP_ID")
    features = int(dut.ACL_EN.value) | int(dut.PAGE_1G_EN.value) << 1
    hep_build = features | TOTAL_VFS << 8 | QUEUE_PAIRS << 16
    bench.check_equal((await window.read_dword(0x008)) & 0xFFFFFF, hep_build, "HEP_BUILD")
    await window.write_qword(0x010, 0x0123456789ABCDEF)
    bench.check_equal(await window.read_qword(0x010), 0x0123456789ABCDEF, "SCRATCH qword")

    # Reads outstanding beyond the 8 NP credits
    reads = [cocotb.start_soon(window.read_dword(offset)) for offset in (0x000, 0x010) * 12]
    values = [await read for read in reads]
    bench.check_equal(values, [HEP_ID, 0x89ABCDEF] * 12, "24 reads issued at once")
    bench.check_equal(bench.shim.np_credits_low, 0, "lowest NP credit count")

    # MSI-X
    msix_control = await pf.config_read_word(MSIX_CAP + 2)
    bench.check_equal((msix_control & 0x7FF) + 1, PF_MSIX_VECTORS, "PF MSI-X table size")
    bench.check_equal(await pf.config_read_dword(MSIX_CAP + 4), PF_MSIX_TABLE, "PF MSI-X table offset, BIR 0")
    bench.check_equal(await pf.config_read_dword(MSIX_CAP + 8), PF_MSIX_PBA, "PF MSI-X PBA offset, BIR 0")

    vectors = await pf.alloc_irq_vectors(PF_MSIX_VECTORS, PF_MSIX_VECTORS)
    bench.check_equal(vectors, PF_MSIX_VECTORS, "PF MSI-X vectors allocated")
    msix_control = await pf.config_read_word(MSIX_CAP + 2)
    bench.check(msix_control & 0x8000, "PF MSI-X Enable set")

    mismatches = 0
    for index in range(PF_MSIX_VECTORS):
        entry = PF_MSIX_TABLE + index * 16
        expected = pf.msi_vectors[index]
        address = await window.read_qword(entry)
        data = await window.read_dword(entry + 8)
        control = await window.read_dword(entry + 12)
        if (address, data, control) != (expected.addr, expected.data, 0):
            mismatches += 1
            bench.check(False, f"PF MSI-X entry {index}: seen {address:#x} {data:#x} {control:#x}, "
                               f"expected {expected.addr:#x} {expected.data:#x} 0")
    bench.check(mismatches == 0, "PF MSI-X table reads back")

    # Mask one vector and read the entry back
    await window.write_dword(PF_MSIX_TABLE + 5 * 16 + 12, 1)
    bench.check_equal(await window.read_dword(PF_MSIX_TABLE + 5 * 16 + 12), 1, "PF MSI-X vector 5 mask")
    bench.check_equal(await window.read_qword(PF_MSIX_PBA), 0, "PF MSI-X PBA")

    await bench.finish()


@cocotb.test(timeout_time=TEST_TIMEOUT_US, timeout_unit="us")
async def sriov_enable(dut):
    bench = Bench(dut)
    await bench.reset()
    await bench.enumerate()
    pf = bench.pf
    await pf.enable_device()
    await pf.set_master()

    # SR-IOV capability
    bench.check_equal(await pf.config_read_word(SRIOV_CAP + SRIOV_INITIAL), TOTAL_VFS, "InitialVFs")
    bench.check_equal(await pf.config_read_word(SRIOV_CAP + SRIOV_TOTAL), TOTAL_VFS, "TotalVFs")
    bench.check_equal(await pf.config_read_word(SRIOV_CAP + SRIOV_OFFSET), 1, "First VF Offset")
    bench.check_equal(await pf.config_read_word(SRIOV_CAP + SRIOV_STRIDE), 1, "VF Stride")
    bench.check_equal(await pf.config_read_word(SRIOV_CAP + SRIOV_VF_DEVICE), VF_DEVICE_ID, "VF Device ID")
    bench.check_equal(await pf.config_read_dword(SRIOV_CAP + SRIOV_PAGE_SIZES), 1, "Supported Page Sizes")

    # No VF before VF Enable
    status, _ = await bench.config_read(bench.vf_id(1), 0x00)
    bench.check_equal(status, CplStatus.UR, "VF 1 configuration read before VF Enable")

    # NumVFs
    await pf.config_write_word(SRIOV_CAP + SRIOV_NUM_VFS, TOTAL_VFS + 1)
    bench.check_equal(await pf.config_read_word(SRIOV_CAP + SRIOV_NUM_VFS), TOTAL_VFS,
                      "NumVFs written above TotalVFs")
    await pf.config_write_word(SRIOV_CAP + SRIOV_NUM_VFS, TOTAL_VFS)
    bench.check_equal(await pf.config_read_word(SRIOV_CAP + SRIOV_NUM_VFS), TOTAL_VFS, "NumVFs")

    # VF BAR sizing
    vf_bar = SRIOV_CAP + SRIOV_VF_BAR0
    await pf.config_write_dword(vf_bar, 0xFFFFFFFF)
    await pf.config_write_dword(vf_bar + 4, 0xFFFFFFFF)
    low = await pf.config_read_dword(vf_bar)
    high = await pf.config_read_dword(vf_bar + 4)
    bench.check_equal(low & 0xF, 0x4, "VF BAR0 type (64-bit, non-prefetchable)")
    size = ((~((high << 32) | (low & ~0xF))) & ((1 << 64) - 1)) + 1
    bench.check_equal(size, VF_BAR0_SIZE, "VF BAR0 size per VF")
    for bar in range(2, 6):
        await pf.config_write_dword(vf_bar + bar * 4, 0xFFFFFFFF)
        bench.check_equal(await pf.config_read_dword(vf_bar + bar * 4), 0, f"VF BAR{bar}")

    aperture = VF_BAR0_SIZE * TOTAL_VFS
    vf_base = await bench.open_vf_window(aperture)
    await pf.config_write_dword(vf_bar, vf_base & 0xFFFFFFF0)
    await pf.config_write_dword(vf_bar + 4, vf_base >> 32)
    bench.check_equal(await pf.config_read_dword(vf_bar), (vf_base & 0xFFFFFFF0) | 0x4, "VF BAR0 address")

    # VF Enable with ARI, memory space still off
    control = ARI_HIER | VF_ENABLE
    await pf.config_write_word(SRIOV_CAP + SRIOV_CTRL, control)
    bench.check_equal(await pf.config_read_word(SRIOV_CAP + SRIOV_CTRL) & 0x1F, control, "SR-IOV Control")

    # VF configuration space
    for index in (1, 2, TOTAL_VFS):
        vf = bench.vf_id(index)
        status, value = await bench.config_read(vf, 0x00)
        bench.check_equal(status, CplStatus.SC, f"VF {index} ID read status")
        bench.check_equal(value, 0xFFFFFFFF, f"VF {index} Vendor and Device ID")
        status, value = await bench.config_read(vf, 0x10)
        bench.check_equal(value, 0, f"VF {index} BAR0 in its header")
        status, value = await bench.config_read(vf, 0x34)
        bench.check_equal(value & 0xFF if value is not None else None, PCIE_CAP,
                          f"VF {index} capability pointer")
        status, value = await bench.config_read(vf, PCIE_CAP)
        bench.check_equal(value & 0xFF if value is not None else None, PciCapId.EXP,
                          f"VF {index} PCIe capability ID")
        status, value = await bench.config_read(vf, PCIE_CAP + 4)
        bench.check(value is not None and value & (1 << 28), f"VF {index} FLR capable")
        status, value = await bench.config_read(vf, MSIX_CAP)
        if value is None:
            bench.check(False, f"VF {index} MSI-X capability read status {status}")
        else:
            bench.check_equal(value & 0xFF, PciCapId.MSIX, f"VF {index} MSI-X capability ID")
            bench.check_equal(((value >> 16) & 0x7FF) + 1, VF_MSIX_VECTORS, f"VF {index} MSI-X table size")
        status, value = await bench.config_read(vf, MSIX_CAP + 4)
        bench.check_equal(value, VF_MSIX_TABLE, f"VF {index} MSI-X table offset, BIR 0")
        status, value = await bench.config_read(vf, MSIX_CAP + 8)
        bench.check_equal(value, VF_MSIX_PBA, f"VF {index} MSI-X PBA offset, BIR 0")
        status, value = await bench.config_read(vf, VF_ARI_CAP)
        bench.check_equal(value & 0xFFFF if value is not None else None, PciExtCapId.ARI,
                          f"VF {index} ARI capability ID")

    status, _ = await bench.config_read(bench.vf_id(TOTAL_VFS + 1), 0x00)
    bench.check_equal(status, CplStatus.UR, "function past the last VF")

    # VF memory space is off until VF MSE
    status = await bench.mem_read_status(vf_base)
    bench.check_equal(status, CplStatus.UR, "VF 1 BAR0 read with VF MSE clear")

    control |= VF_MSE
    await pf.config_write_word(SRIOV_CAP + SRIOV_CTRL, control)

    rc = bench.rc
    for index in (1, 2, 33, TOTAL_VFS):
        base = vf_base + (index - 1) * VF_BAR0_SIZE
        bench.check_equal((await rc.mem_read_dword(base)) & 0x7F, index, f"VF_ID of VF {index}")
    bench.check_equal(await pf.bar_window[0].read_dword(0x000), HEP_ID, "HEP_ID with VFs on")

    # One VF MSI-X entry
    entry = vf_base + VF_BAR0_SIZE + VF_MSIX_TABLE + 3 * 16
    await rc.mem_write_dword(entry, 0xFEE01000)
    await rc.mem_write_dword(entry + 4, 0x00000001)
    await rc.mem_write_dword(entry + 8, 0x0000BEEF)
    await rc.mem_write_dword(entry + 12, 0)
    seen = [await rc.mem_read_dword(entry + offset) for offset in (0, 4, 8, 12)]
    bench.check_equal(seen, [0xFEE01000, 0x00000001, 0x0000BEEF, 0], "VF 2 MSI-X entry 3")

    # NumVFs is held while VF Enable is set
    await pf.config_write_word(SRIOV_CAP + SRIOV_NUM_VFS, 4)
    bench.check_equal(await pf.config_read_word(SRIOV_CAP + SRIOV_NUM_VFS), TOTAL_VFS,
                      "NumVFs written while VF Enable is set")
    status, value = await bench.config_read(bench.vf_id(TOTAL_VFS), 0x00)
    bench.check_equal(status, CplStatus.SC, f"VF {TOTAL_VFS} still present")
    last = vf_base + (TOTAL_VFS - 1) * VF_BAR0_SIZE
    bench.check_equal((await rc.mem_read_dword(last)) & 0x7F, TOTAL_VFS, f"VF_ID of VF {TOTAL_VFS} after the write")

    await bench.finish()
