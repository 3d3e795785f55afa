#!/usr/bin/env python3
# ============================================================================
# quota.py
# Mutant rows each unit needs by its lines of logic
# ============================================================================
"""usage: quota.py

Prints the lines of logic of every unit, the rows it needs (one per 300
lines and at least three) and the rows of mutants.tsv it holds. Exits 1
when a unit holds fewer rows than it needs.
"""
import math
import re
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
TABLE = ROOT / "dv/mutants/mutants.tsv"
LINES_PER_ROW = 300
MINIMUM_ROWS = 3

# Units of the table and their RTL files
UNITS = {
    "fetch": ["flu_itlb", "flu_icache", "flu_icache_f2", "flu_icache_f3", "flu_icache_inval",
              "flu_icache_miss", "flu_icache_replay", "flu_icache_store", "flu_prefetch"],
    "bpu": ["flu_bpu", "flu_bpu_bp2", "flu_btb", "flu_l0_btb", "flu_ras", "flu_ind_pred", "flu_tage"],
    "ftq": ["flu_ftq", "flu_ftq_cut", "flu_ftq_fetch", "flu_ftq_flush", "flu_ftq_loop",
            "flu_ftq_store", "flu_ftq_tail", "flu_ftq_train"],
    "ftq_path": ["flu_ftq_path"],
    "decode": ["flu_decode", "flu_decoder", "flu_decode_priv", "flu_decoder_vec", "flu_rvc_expand"],
    "aligner": ["flu_aligner", "flu_aligner_slots", "flu_aligner_used", "flu_predecode"],
    "sequencer": ["flu_sequencer", "flu_seq_class", "flu_seq_crack", "flu_seq_desc", "flu_seq_rom",
                  "flu_seq_step", "flu_seq_vtype"],
    "fusion": ["flu_fusion"],
    "sp_tracker": ["flu_sp_tracker", "flu_sp_tracker_sums"],
    "uop_queue": ["flu_uop_queue", "flu_uop_queue_loop", "flu_uop_queue_replay", "flu_uop_queue_stream",
                  "flu_uop_queue_table", "flu_uop_queue_xfer"],
    "uop_cache": ["flu_uop_cache", "flu_uop_cache_fill", "flu_uop_cache_pack", "flu_uop_cache_records",
                  "flu_uop_cache_tags"],
    "uc_merge": ["flu_uc_merge"],
    "uc_trim": ["flu_uc_trim"],
    "uc_fill": ["flu_uc_fill_port", "flu_uc_fill_stack"],
    "csr": ["flu_csr"],
}

# Comments, blank lines, directives, ports and declarations are not logic
NOT_LOGIC = re.compile(r"^\s*(//|`|$|import|localparam|parameter|typedef|input|output|module|endmodule"
                       r"|logic\s*\[?.*;\s*$|\);\s*$|\(\s*$)")


def logic_lines(module):
    text = (ROOT / "rtl" / f"{module}.sv").read_text().splitlines()
    return sum(1 for line in text if not NOT_LOGIC.match(line))


def main():
    rows = {}
    for line in TABLE.read_text().splitlines():
        fields = line.split("\t")
        if line.startswith("M"):
            rows[fields[1]] = rows.get(fields[1], 0) + 1
    short = 0
    print(f"{'unit':<12} {'lines':>6} {'needs':>6} {'rows':>5} {'missing':>8}")
    for unit, modules in UNITS.items():
        lines = sum(logic_lines(module) for module in modules)
        needs = max(MINIMUM_ROWS, math.ceil(lines / LINES_PER_ROW))
        held = rows.get(unit, 0)
        missing = max(0, needs - held)
        short += missing
        print(f"{unit:<12} {lines:>6} {needs:>6} {held:>5} {missing:>8}")
    for unit in rows:
        if unit not in UNITS:
            sys.exit(f"unit {unit} of the table has no file list")
    return 1 if short else 0


if __name__ == "__main__":
    sys.exit(main())
