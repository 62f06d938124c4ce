"""Share-domain facts of dpk_cmp for dv/lib/share_domains.py."""

TOP = "dpk_cmp"
DATA_W = 64

# valid, last and strb of a stream are controls, the received words are public
SHARE_INPUTS = {
    "acc_cmp_strm0_i": (0, DATA_W),
    "keccak_cmp_strm0_i": (0, DATA_W),
    "scratch_cmp_strm0_i": (0, DATA_W),
    "acc_cmp_strm1_i": (1, DATA_W),
    "keccak_cmp_strm1_i": (1, DATA_W),
    "scratch_cmp_strm1_i": (1, DATA_W),
}

OUTPUTS = {
    "cmp_wr_strm0_o": ({0}, DATA_W),
    "cmp_wr_strm1_o": ({1}, DATA_W),
    "key_data_o": ({0, 1}, 256),
}

GADGET = "dpk_hpc3_and"

OPENINGS = ()

# the key port sends share 0 and share 1 at different times
MERGE_OUTPUT = "key_data_o"
