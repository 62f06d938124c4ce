"""Share-domain facts of dpk_conv for dv/lib/share_domains.py."""

TOP = "dpk_conv"
NW = 16
B2A_W = 32
RED_W = 18

# SubModN adds the complement of s_A^(1) to share 0, so s_A^(1) enters in share 0's domain; the
# valid bits are controls
SHARE_INPUTS = {
    "mul_conv_submodn_i": [(0, 0, NW), (1, NW, NW), (0, 2 * NW, NW)],
    "samp_conv_b2a0_i": (0, B2A_W),
    "samp_conv_b2a1_i": (1, B2A_W),
    "samp_conv_red0_i": (0, RED_W + 1),
    "samp_conv_red1_i": (1, RED_W + 1),
}

# the arithmetic value and both carries of a conversion are data
OUTPUTS = {
    "conv_mul_submodn_o": ({0}, NW),
    "conv_samp_b2a0_o": ({0}, B2A_W + 2),
    "conv_samp_b2a1_o": ({1}, B2A_W + 2),
    "conv_samp_red0_o": ({0}, NW),
    "conv_samp_red1_o": ({1}, NW),
}

GADGET = ("dpk_hpc1_and", "dpk_hpc2_and")

# SubModN opens s - s_A^(1) and B2A opens x minus its fresh mask, both share 0 by construction
OPENINGS = ("u_submodn.$driver$sa0_q", "u_b2a.$driver$arith0_q")

MERGE_OUTPUT = None
