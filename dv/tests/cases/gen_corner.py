import gen_top
from gen_top import model, regs

CHAIN_DEPTH = 10

# channel and broadband levels on both sides of the midpoint, and the spectral tilt
EQUAL_FEATURES = [1, 4, 7, 10, 13, 16, 19, 22, 23, 2]

# Swaps are timed from the rise of link_active_o, one cycle after the slot, so the next boundary at hop 16
# follows 61,599 cycles later. The last plane comes 1,200 cycles after the boundary in this setup (taken
# from the monitor log) and the swap command two cycles after the wait, so every offset lands inside the
# 146-cycle traversal. The check fails if one misses it.
LINK_TO_PLANE = 61599 + 1200 - 1
SWAP_OFFSETS = [2, 50, 100, 144]


def node_address(tree, image, node):
    return 0x8000 + 0x800 * tree + 0x400 * image + 4 * node


def chain_trees(test, image, final_scores, exit_scores, bucket):
    """Chains whose thresholds are the features of the last frame, with a leaf per exit level."""
    trees = test.build.tree_count
    strategies = test.build.strategy_count
    test.cmd("trees_from_features %d %d %d %s" % (CHAIN_DEPTH, trees, image,
                                                   " ".join(str(f) for f in EQUAL_FEATURES)))
    for tree in range(trees):
        for level in range(CHAIN_DEPTH):
            scores = [0] * strategies
            scores[1 + level % (strategies - 1)] = exit_scores
            test.write(node_address(tree, image, 2 * level + 2), model.make_leaf(bucket, scores))
        scores = [0] * strategies
        scores[0] = final_scores
        test.write(node_address(tree, image, 2 * CHAIN_DEPTH - 1), model.make_leaf(bucket, scores))
    test.setup["chain_features"] = EQUAL_FEATURES


def t_swap_mid_traversal(test):
    gen_top.periodic_setup(test, 0.06)
    test.wait_ms(30)
    test.mark("trees")
    chain_trees(test, 0, 1, 1, 3)
    test.swap()
    test.wait_ms(3)
    chain_trees(test, 1, 2, 2, 4)
    test.wait_ms(2)
    for index, offset in enumerate(SWAP_OFFSETS):
        test.mark("swap_%d" % index)
        # timed from the link frame of the previous slot
        test.cmd("wait_link 1")
        test.cmd("wait %d" % (LINK_TO_PLANE + offset))
        test.swap()
        test.cmd("wait 4")
        test.cmd("readlog %04x" % regs.ADDR["STATUS"])
        test.wait_ms(2.5)
        test.cmd("readlog %04x" % regs.ADDR["STATUS"])
    test.wait_ms(2)
    test.setup["checks"] += ["chain", "no_drop", "swap_traversal"]


def t_threshold_equal(test):
    gen_top.periodic_setup(test, 0.055)
    test.wait_ms(30)
    test.mark("trees")
    chain_trees(test, 0, 1, 1, 3)
    test.swap()
    test.wait_ms(14)
    test.setup["checks"] += ["chain", "no_drop", "threshold_equal"]


def single_leaf_trees(test, image, strategy, bucket):
    scores = [0] * test.build.strategy_count
    scores[strategy] = 7
    for tree in range(test.build.tree_count):
        test.write(node_address(tree, image, 0), model.make_leaf(bucket, scores))


def t_dwell_flip(test):
    # image 1 votes for strategy 1, image 0 for strategy 2, both from the same bucket
    single_leaf_trees(test, 1, 1, 5)
    test.swap()
    test.field("arb", "dwell_frames", 8)
    test.field("arb", "crossfade_frames", 4)
    test.field("arb", "confirm_frames", 1)
    test.field("arb", "margin", 1)
    test.field("arb", "refill_frames", 20)
    test.field("arb", "bucket_depth", 1)
    gen_top.standard_setup(test, hop=8, arb_fast=False, trees=False)
    test.wait_ms(1)
    single_leaf_trees(test, 0, 2, 5)
    test.audio(gen_top.concat(gen_top.silence(0.002), gen_top.speech_mix(test, 0.04)))
    test.mark("flip")
    # one swap per slot, so the active image and the request change every frame
    for _ in range(72):
        test.cmd("wait_link 1")
        test.swap()
    test.mark("flip_end")
    test.wait_ms(1)
    test.setup["checks"] += ["chain", "no_drop", "dwell_flip"]


TESTS = {
    "corner-swap-mid-traversal": (t_swap_mid_traversal, 41),
    "corner-threshold-equal": (t_threshold_equal, 42),
    "corner-dwell-flip": (t_dwell_flip, 43),
}
