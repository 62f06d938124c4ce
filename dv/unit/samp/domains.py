"""Share-domain facts of dpk_samp for dv/lib/share_domains.py."""

TOP = "dpk_samp"
WORD_W = 64
NW = 16
COEF_W = 16
B2A_W = 32
RED_W = 18

# valid, last and strb of a stream and the valid bits of the conversion ports are controls
SHARE_INPUTS = {
    "keccak_samp_strm0_i": (0, WORD_W),
    "keccak_samp_strm1_i": (1, WORD_W),
    "coef0_samp_rdata_i": (0, COEF_W),
    "coef1_samp_rdata_i": (1, COEF_W),
    "conv_samp_b2a0_i": (0, B2A_W + 2),
    "conv_samp_b2a1_i": (1, B2A_W + 2),
    "conv_samp_red0_i": (0, NW),
    "conv_samp_red1_i": (1, NW),
}

# the dense vector is public and sampled from share 0 of the squeeze, where the hash unit puts it
OUTPUTS = {
    "samp_coef0_req_o": ({0}, COEF_W),
    "samp_coef1_req_o": ({1}, COEF_W),
    "samp_dense_req_o": ({0}, WORD_W),
    "samp_conv_b2a0_o": ({0}, B2A_W),
    "samp_conv_b2a1_o": ({1}, B2A_W),
    "samp_conv_red0_o": ({0}, RED_W + 1),
    "samp_conv_red1_o": ({1}, RED_W + 1),
}

GADGET = "dpk_hpc2_and"

# the threshold compare opens its carry and the duplicate check its accept bits, and both are
# public decisions of the rejection sampler
OPENINGS = ()

DECISIONS = ("$driver$below_threshold_q", "$driver$accept_q")

MERGE_OUTPUT = None
