# =============================================================================
# monitor.py : candidate stream and status monitors for tq_pfc
# =============================================================================
STREAM_PREFIX = ("m_pf0", "m_pf1", "m_pf2")
NPORT = 8


def _known(signal):
    value = signal.value
    if not value.is_resolvable:
        raise ValueError(f"{signal._path} is {value}, not known")
    return value


def _bit(signal):
    return int(_known(signal))


def _word(signal):
    return _known(signal).to_unsigned()


class StreamMonitor:
    """Samples the three candidate streams once per cycle."""

    def __init__(self, dut):
        self.streams = []
        for prefix in STREAM_PREFIX:
            self.streams.append((getattr(dut, prefix + "_tvalid"), getattr(dut, prefix + "_tdata"),
                                 getattr(dut, prefix + "_tlast"), getattr(dut, prefix + "_tuser")))

    def sample(self):
        beats = []
        for valid, data, last, user in self.streams:
            beats.append((_bit(valid), _word(data), _bit(last), _bit(user)))
        return beats


class StatusMonitor:
    """Adds up the status strobes of the units inside the top level.

    The strobes are read by their top-level wire names. Each bit of the
    per-port vectors and of the vertex strobes is taken as one event of its
    counter, ing_stat_oos as a count for the cycle, and the drop counts and
    out_stat_trunc once on their valid.
    """

    def __init__(self, dut):
        self.dut = dut
        self.clear()
        self.events = []
        self.frozen = []
        self.trunc = []
        self.log = []

    def count(self, cycle, name, amount, port=None):
        if not amount:
            return
        if port is None:
            self.counts[name] += amount
        else:
            self.counts[name][port] += amount
        self.log.append((cycle, name, port, amount))

    def clear(self):
        """Counters back to zero, as presetn does to the status registers."""
        self.counts = {"drop_trk": 0, "drop_had": 0, "drop_em": 0, "drop_mu": 0,
                       "out_trunc": 0, "vtx_missing": 0, "vtx_late": 0, "vtx_unmatched": 0,
                       "vtx_dup": 0, "align_err": [0] * NPORT, "proto_err": [0] * NPORT,
                       "out_of_sector": 0}

    def sample(self, cycle):
        dut = self.dut

        # per-event input status
        if _bit(dut.ing_evt_valid):
            record = {"cycle": cycle, "tag": _word(dut.ing_evt_tag),
                      "link_err": _bit(dut.ing_evt_link_err)}
            for kind in ("trk", "had", "em", "mu"):
                value = _word(getattr(dut, "ing_evt_drop_" + kind))
                record["drop_" + kind] = value
                self.count(cycle, "drop_" + kind, value)
            self.events.append(record)

        # per-port errors
        for name in ("align_err", "proto_err"):
            vector = _word(getattr(dut, "ing_stat_" + name))
            if vector:
                for port in range(NPORT):
                    self.count(cycle, name, (vector >> port) & 1, port)
        self.count(cycle, "out_of_sector", _word(dut.ing_stat_oos))

        # vertex
        if _bit(dut.vtx_frz_valid):
            missing = _bit(dut.vtx_frz_missing)
            self.count(cycle, "vtx_missing", missing)
            self.frozen.append({"cycle": cycle, "tag": _word(dut.vtx_frz_tag),
                                "missing": missing, "z0": dut.vtx_frz_z0.value.to_signed()})
        self.count(cycle, "vtx_late", _bit(dut.vtx_stat_late))
        self.count(cycle, "vtx_unmatched", _bit(dut.vtx_stat_unmatched))
        self.count(cycle, "vtx_dup", _bit(dut.vtx_stat_dup))

        # output truncation
        if _bit(dut.out_stat_valid):
            value = _word(dut.out_stat_trunc)
            self.count(cycle, "out_trunc", value)
            self.trunc.append((cycle, value))
