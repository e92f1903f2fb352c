# =============================================================================
# tb_jm_reduced.py : tq_jetmet top-level tests at the layout capacities
# =============================================================================
import os
import pathlib
import re
import sys

HERE = pathlib.Path(__file__).resolve().parent
ROOT = HERE.parents[1]
sys.path.insert(0, str(HERE))

TESTS = ["test_physics", "test_full", "test_seeds", "test_back_to_back"]


def layout_defines(path=ROOT / "syn" / "tq_jetmet" / "config.mk"):
    """TQJ_NRANK and TQJ_NJET of the reduced build that make pnr lays out."""
    text = pathlib.Path(path).read_text().replace("\\\n", " ")
    block = re.search(r"^ifeq \(\$\(TQ_SIZE\),reduced\)\n(.*?)^endif", text, re.M | re.S)
    found = dict(re.findall(r"-D(TQJ_NRANK|TQJ_NJET)=(\d+)", block.group(1) if block else ""))
    if set(found) != {"TQJ_NRANK", "TQJ_NJET"}:
        raise ValueError(f"no reduced TQJ_NRANK and TQJ_NJET in {path}")
    return found


if __name__ == "__main__":
    import cocotb_tools.runner
    import tb_jetmet
    import tqrun

    cocotb_tools.runner.MAX_PARALLEL_BUILD_JOBS = 2
    defines = layout_defines()

    # the model in the simulation takes the same capacities from the environment
    os.environ.update(defines)
    tqrun.run_bench("tb_jm_reduced", "tq_jetmet", tb_jetmet.sources(), ["tb_jetmet"], HERE,
                    extra_args=[f"-D{name}={value}" for name, value in defines.items()],
                    testcase=TESTS)
