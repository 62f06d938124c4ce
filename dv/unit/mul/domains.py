"""Share-domain facts of dpk_mul for dv/lib/share_domains.py."""

TOP = "dpk_mul"
LANES = 4
NW = 16
WORD_W = 64
DENSE_ADDR_W = 10
DENSE_REQ_W = 2 + DENSE_ADDR_W + WORD_W

# the rotation share s_A^(1) is drawn from the randomness port and counts as a mask, so the
# converted s - s_A^(1) is the share-0 value of each support index
SHARE_INPUTS = {
    "coef0_mul_rdata_i": (0, NW),
    "coef1_mul_rdata_i": (1, NW),
    "acc0_mul_rdata_i": (0, WORD_W),
    "acc1_mul_rdata_i": (1, WORD_W),
    "conv_mul_submodn_i": (0, NW),
}

# the dense read address of each lane follows share 0 of its support index (Algorithm 2 of the
# masked HQC paper), its chip select stays public
OUTPUTS = {
    "mul_acc0_wr_o": ({0}, WORD_W),
    "mul_acc1_wr_o": ({1}, WORD_W),
    "mul_conv_submodn_o": [({1}, NW, NW), ({0}, 2 * NW, NW)],
    "mul_dense_req_o": [({0}, lane * DENSE_REQ_W + WORD_W, DENSE_ADDR_W) for lane in range(LANES)],
}

GADGET = None

OPENINGS = ()

MERGE_OUTPUT = None

# every converted value of a chunk carries the same s_A^(1), so each staged value is an entry of
# its own and the conversion result bus and its copy carry all of them in turn
ENTRY_REGISTERS = {
    f"g_entry[{lane}].g_share[{field}].u_share.$driver$data_q": f"{('rot', 'pos')[field]} {lane}"
    for lane in range(LANES) for field in range(2)
}

ENTRY_BUSES = {
    "conv_mul_submodn_i": NW,
    "u_prep.$driver$result_q": None,
}

# each read branch adds its mask word to the word extracted at the rotation and the one-hot word
# at the position of its entry, and the write stage takes only such masked words; properties P4 and
# P5 of the masked HQC paper, not this labelling, cover those registers and their bound checkers
# assert them
ENTRY_MASKED = ("u_branch.$driver$out_q",)
