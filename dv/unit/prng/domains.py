"""Share-domain facts of the draw path of dpk_prng for dv/lib/share_domains.py."""

TOP = "dpk_prng_draw"
WORD_W = 64

# the capture bus brings the share-0 words of a secret and then its share-1 words, so it has no
# domain of its own: the slots of one share are an entry, and the bus is checked against both
SHARE_INPUTS = {}

OUTPUTS = {}

GADGET = None

OPENINGS = ()

MERGE_OUTPUT = None

SLOTS = 4

ENTRY_REGISTERS = {
    f"g_slot[{slot}].u_share{share}.$driver$data_q": f"share {share} buffer"
    for slot in range(SLOTS) for share in range(2)
}

ENTRY_BUSES = {
    "capture_draw_word_i": WORD_W,
}
