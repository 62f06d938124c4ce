"""Share-domain facts of dpk_rs for dv/lib/share_domains.py."""

TOP = "dpk_rs"
WORD_W = 64
SYM_W = 8

# valid and last of a symbol and valid, last and strb of a stream are controls
SHARE_INPUTS = {
    "rm_rs_sym0_i": (0, SYM_W),
    "rm_rs_sym1_i": (1, SYM_W),
    "scratch_rs_strm0_i": (0, WORD_W),
    "scratch_rs_strm1_i": (1, WORD_W),
}

OUTPUTS = {
    "rs_rm_sym0_o": ({0}, SYM_W),
    "rs_rm_sym1_o": ({1}, SYM_W),
    "rs_scratch_strm0_o": ({0}, WORD_W),
    "rs_scratch_strm1_o": ({1}, WORD_W),
}

GADGET = "dpk_hpc3_and"

OPENINGS = ()

MERGE_OUTPUT = None
