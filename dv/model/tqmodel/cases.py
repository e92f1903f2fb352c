# =============================================================================
# cases.py : directed case files
# =============================================================================
import json
import pathlib

import numpy as np

from .config import Config
from .trace import EventSpec, build_trace

CONFIG_CYCLE = 0


def save_case(path, description, events, config=None, build=None, resets=(), writes=(),
              generator="scripts/gen_cases.py"):
    build = dict(build or {})
    data = {
        "generated_by": generator,
        "description": description,
        "config": dict(config or {}),
        "build": build,
        "resets": [list(r) for r in resets],
        "writes": [[c, fields, bool(commit)] for c, fields, commit in writes],
        "events": [e.to_dict() for e in events],
    }
    pathlib.Path(path).write_text(json.dumps(data, indent=1, sort_keys=True) + "\n")


def load_case(path):
    """(events, trace) of a case file.

    Configuration of the case is written to staging on cycle 0 with COMMIT,
    so the aligning event takes it as its snapshot, as the block would after
    software has programmed it. Resets and later writes are relative to the
    first header.
    """
    data = json.loads(pathlib.Path(path).read_text())
    events = [EventSpec.from_dict(e) for e in data["events"]]
    build = dict(data.get("build", {}))
    gap_seed = build.pop("gap_seed", None)
    build.setdefault("lead", 10)
    gaps = None if gap_seed is None else np.random.default_rng(gap_seed)
    trace = build_trace(events, gaps=gaps, **build)
    lead = build["lead"]
    config = dict(data.get("config", {}))
    orbit_len = build.get("orbit_len", Config().orbit_len)
    if orbit_len != Config().orbit_len:
        config.setdefault("orbit_len", orbit_len)
    if config:
        trace.writes.append((CONFIG_CYCLE, config, True))
    for cycle, fields, commit in data.get("writes", []):
        trace.writes.append((lead + cycle, fields, commit))
    trace.resets = [(lead + a, lead + b) for a, b in data.get("resets", [])]
    trace.description = data.get("description", "")
    return events, trace
