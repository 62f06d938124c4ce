"""Share-domain facts of the draw path of dpk_prng for dv/lib/share_domains.py."""

TOP = "dpk_prng_draw"
WORD_W = 64

# the capture bus brings the share-0 words of a secret and then its share-1 words, so it has no
# domain of its own: each buffer is an entry and the bus is checked against both
SHARE_INPUTS = {}

OUTPUTS = {}

GADGET = None

OPENINGS = ()

MERGE_OUTPUT = None

ENTRY_REGISTERS = {
    "$driver$share0_q": "share 0 buffer",
    "$driver$share1_q": "share 1 buffer",
}

ENTRY_BUSES = {
    "capture_draw_word_i": WORD_W,
}
