# =============================================================================
# drivers.py : link, reset and APB drivers for tq_pfc
# =============================================================================
from cocotb.triggers import RisingEdge, Timer
from cocotbext.apb import ApbBus, ApbMaster

PORT_PREFIX = ("s_trk0", "s_trk1", "s_trk2", "s_had0", "s_had1", "s_em0", "s_em1", "s_mu")
CLOCK_PS = 3125
RESET_CYCLES = 5


def _in_windows(windows, cycle):
    return any(first <= cycle <= last for first, last in windows)


class LinkDriver:
    """Puts one trace on the object links, the vertex link and the resets."""

    def __init__(self, dut, trace):
        self.dut = dut
        self.trace = trace
        self.links = []
        for prefix in PORT_PREFIX:
            self.links.append((getattr(dut, prefix + "_tvalid"), getattr(dut, prefix + "_tdata"),
                               getattr(dut, prefix + "_tlast"), getattr(dut, prefix + "_tuser")))
        self.vtx = (dut.s_vtx_tvalid, dut.s_vtx_tdata, dut.s_vtx_tlast)
        self.link_state = [None] * len(self.links)
        self.vtx_state = None
        self.aresetn = None
        self.presetn = None

    def idle(self):
        for valid, data, last, user in self.links:
            valid.value = 0
            data.value = 0
            last.value = 0
            user.value = 0
        self.vtx[0].value = 0
        self.vtx[1].value = 0
        self.vtx[2].value = 0
        self.link_state = [(0, 0, 0, 0)] * len(self.links)
        self.vtx_state = (0, 0, 0)

    def set_resets(self, aresetn, presetn):
        if aresetn != self.aresetn:
            self.dut.aresetn.value = aresetn
            self.aresetn = aresetn
        if presetn != self.presetn:
            self.dut.presetn.value = presetn
            self.presetn = presetn

    def apply(self, cycle):
        """Inputs for trace cycle `cycle`, written just after its opening edge."""
        trace = self.trace
        self.set_resets(0 if _in_windows(trace.resets, cycle) else 1,
                        0 if _in_windows(getattr(trace, "presets", []), cycle) else 1)

        # object links
        for port, signals in enumerate(self.links):
            beat = trace.ports[port].get(cycle)
            state = (0, 0, 0, 0) if beat is None else (1, beat[0], beat[1], beat[2])
            if state != self.link_state[port]:
                for signal, value in zip(signals, state):
                    signal.value = value
                self.link_state[port] = state

        # vertex link
        word = trace.vtx.get(cycle)
        state = (0, 0, 0) if word is None else (1, word[0], word[1])
        if state != self.vtx_state:
            for signal, value in zip(self.vtx, state):
                signal.value = value
            self.vtx_state = state


async def initial_reset(dut, driver):
    """Both resets low together, then trace cycle 0 opens on the next edge."""
    driver.idle()
    driver.set_resets(0, 0)
    for _ in range(RESET_CYCLES):
        await RisingEdge(dut.clk)


def apb_master(dut):
    # pslverr is left off the master's bus because the environment predicts
    # and checks it per access, and the master would stop on a refused write.
    bus = ApbBus.from_prefix(dut, None, optional_signals=["penable", "pstrb", "pprot"])
    return ApbMaster(bus, dut.clk, timeout_max=64)


class ApbMonitor:
    """Records every APB access as seen at the pins, and the bus rules of each cycle."""

    def __init__(self, dut):
        self.dut = dut
        self.accesses = []
        self.errors = []
        self.open = None

    def sample(self, cycle):
        dut = self.dut
        psel = int(dut.psel.value)
        penable = int(dut.penable.value)
        pready = int(dut.pready.value)
        pslverr = int(dut.pslverr.value)
        prdata = dut.prdata.value.to_unsigned()
        presetn = int(dut.presetn.value)

        if psel and not penable:
            self.open = {"setup": cycle, "write": bool(int(dut.pwrite.value)),
                         "offset": dut.paddr.value.to_unsigned(), "done": None,
                         "pslverr": None, "prdata": None}
            self.accesses.append(self.open)
        completing = psel and penable and pready and self.open is not None
        if completing:
            self.open["done"] = cycle
            self.open["pslverr"] = pslverr
            self.open["prdata"] = prdata
            self.open = None

        # pin rules
        if not presetn and pready:
            self.errors.append(f"cycle {cycle}: pready high with presetn low")
        if pslverr and not pready:
            self.errors.append(f"cycle {cycle}: pslverr high without pready")
        read_done = completing and not self.accesses[-1]["write"]
        if prdata and not read_done:
            self.errors.append(f"cycle {cycle}: prdata 0x{prdata:08x} outside a read completion")


async def apb_idle_access(dut, apb, log):
    """One read right after reset, which must complete within the timeout."""
    await Timer(1, unit="ps")
    data = await apb.read(0x000)
    log.info("APB read of 0x000 completed: 0x%s, pslverr %s",
             bytes(data)[::-1].hex(), dut.pslverr.value)
