"""Share-domain facts of dpk_rm for dv/lib/share_domains.py."""

TOP = "dpk_rm"

# valid and last of a symbol are controls
SHARE_INPUTS = {
    "acc0_rm_rdata_i": (0, 64),
    "acc1_rm_rdata_i": (1, 64),
    "rs_rm_sym0_i": (0, 8),
    "rs_rm_sym1_i": (1, 8),
}

# valid and last of a symbol, and chip select and address of a write, are controls
OUTPUTS = {
    "rm_rs_sym0_o": ({0}, 8),
    "rm_rs_sym1_o": ({1}, 8),
    "rm_acc0_wr_o": ({0}, 64),
    "rm_acc1_wr_o": ({1}, 64),
}

GADGET = "dpk_hpc2_and"

# the opened x - r of each conversion lane belongs to share 0 by construction
OPENINGS = ("u_b2a.$driver$arith0_s4",)

MERGE_OUTPUT = None
