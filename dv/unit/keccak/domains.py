"""Share-domain facts of dpk_keccak for dv/lib/share_domains.py."""

TOP = "dpk_keccak"
WORD_W = 64

# valid, last and strb of a stream are controls
SHARE_INPUTS = {
    "abs_strm0_i": (0, WORD_W),
    "abs_strm1_i": (1, WORD_W),
}

OUTPUTS = {
    "keccak_sqz_strm0_o": ({0}, WORD_W),
    "keccak_sqz_strm1_o": ({1}, WORD_W),
}

GADGET = "dpk_hpc3_and"

# public squeezes (H(ek), h) are recombined in a register of their own on the way out
OPENINGS = ("$driver$sqz_open_q",)

MERGE_OUTPUT = None
