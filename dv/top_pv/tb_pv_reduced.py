# =============================================================================
# tb_pv_reduced.py : tq_pvfind top-level tests at the layout size
# =============================================================================
import pathlib
import sys

HERE = pathlib.Path(__file__).resolve().parent
sys.path.insert(0, str(HERE))

# 32 bins of 32 z0 LSB, as make pnr lays the block out
LAYOUT_BIN_SHIFT = 5
TESTS = ["test_physics", "test_back_to_back", "test_same_bin", "test_bin_edges",
         "test_sum_saturation", "test_framing_faults"]

if __name__ == "__main__":
    from pvenv import run_bench

    run_bench("pv_reduced", ["tb_pvfind"], LAYOUT_BIN_SHIFT, testcase=TESTS)
