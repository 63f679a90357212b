"""Reference model of wci_tree, written from the interface specification, section Tree classifier."""

FEATURE_COUNT = 32
FEATURE_W = 12
DEPTH_MAX = 16
SCORE_W = 3
BUILDS = {
    "large": {"trees": 8, "nodes": 256, "strategies": 8},
    "small": {"trees": 4, "nodes": 64, "strategies": 4},
}


def signed12(value):
    value &= 0xFFF
    return value - 0x1000 if value & 0x800 else value


def parity(value):
    return bin(value).count("1") & 1


def branch_word(feature, threshold, left):
    return (feature & 0x1F) << 24 | (threshold & 0xFFF) << 12 | (left & 0xFF)


def leaf_word(scores, bucket):
    word = 1 << 30 | (bucket & 0xF) << 24
    for strategy, score in enumerate(scores):
        word |= (score & 7) << (3 * strategy)
    return word


class TreeModel:
    def __init__(self, build):
        size = BUILDS[build]
        self.trees = size["trees"]
        self.nodes = size["nodes"]
        self.strategies = size["strategies"]
        self.left_mask = self.nodes - 1
        # stored content as host words without parity, plus a parity flip flag
        self.image = [[[None] * self.nodes for _ in range(2)] for _ in range(self.trees)]
        self.flipped = [[[False] * self.nodes for _ in range(2)] for _ in range(self.trees)]
        self.active = 0
        self.swap_pending = False
        self.image_error = False
        self.error_events = 0
        self.enable = (1 << self.trees) - 1
        # compare outcomes seen, by deciding bit (12 for equal) and direction
        self.outcomes = set()

    def reset(self):
        """Reset keeps the ram contents."""
        self.active = 0
        self.swap_pending = False
        self.image_error = False

    # host word with only stored fields kept
    def keep(self, word):
        if word >> 30 & 1:
            score_mask = (1 << (SCORE_W * self.strategies)) - 1
            return 1 << 30 | word & (0xF << 24) | word & score_mask
        return word & (0x1F << 24) | word & (0xFFF << 12) | word & self.left_mask

    def split(self, address):
        return address >> 9 & 7, address >> 8 & 1, address & 0xFF

    def access_error(self, tree, image, node, write):
        if tree >= self.trees or node >= self.nodes:
            return True
        return write and image == self.active

    def write(self, tree, image, node, word):
        if self.access_error(tree, image, node, True):
            return True
        self.image[tree][image][node] = self.keep(word)
        self.flipped[tree][image][node] = False
        return False

    def read(self, tree, image, node):
        if self.access_error(tree, image, node, False):
            return 0, True
        stored = self.image[tree][image][node]
        bit = parity(stored) ^ self.flipped[tree][image][node]
        return stored | bit << 31, False

    def flip_parity(self, tree, image, node):
        self.flipped[tree][image][node] = not self.flipped[tree][image][node]

    def swap_request(self):
        self.swap_pending = True

    def boundary(self, traversing=False):
        if self.swap_pending and not traversing:
            self.active ^= 1
            self.swap_pending = False

    def clear_image_error(self):
        self.image_error = False

    # compare as the engine does, returns (go_right, compare cycles)
    @staticmethod
    def compare(feature, threshold):
        for position in range(FEATURE_W - 1, -1, -1):
            f = feature >> position & 1
            t = threshold >> position & 1
            if f != t:
                cycles = FEATURE_W - position
                if position == FEATURE_W - 1:
                    return t == 1, cycles
                return f == 1, cycles
        return False, FEATURE_W

    def traverse(self, tree, features):
        """Returns (scores, bucket, error, engine cycles E)."""
        node = 0
        cycles = 0
        for depth in range(1, DEPTH_MAX + 1):
            word = self.image[tree][self.active][node]
            assert word is not None, "traversal reads an unwritten node"
            cycles += 2
            if self.flipped[tree][self.active][node]:
                return [0] * self.strategies, 0, True, cycles
            if word >> 30 & 1:
                scores = [word >> (3 * s) & 7 for s in range(self.strategies)]
                return scores, word >> 24 & 0xF, False, cycles
            if depth == DEPTH_MAX:
                return [0] * self.strategies, 0, True, cycles
            feature = features[word >> 24 & 0x1F] & 0xFFF
            threshold = word >> 12 & 0xFFF
            right, compare_cycles = self.compare(feature, threshold)
            self.outcomes.add((FEATURE_W - compare_cycles if feature != threshold else FEATURE_W,
                               right))
            # cross-check against a full-width compare
            assert right == (signed12(feature) > signed12(threshold))
            cycles += compare_cycles
            left = word & self.left_mask
            node = (left + right) & self.left_mask
        raise AssertionError("unreachable")

    def evaluate(self, features):
        """Returns the vote dict and the per-engine cycle counts."""
        results = []
        engine_cycles = []
        for tree in range(self.trees):
            if self.enable >> tree & 1:
                scores, bucket, error, cycles = self.traverse(tree, features)
            else:
                scores, bucket, error, cycles = [0] * self.strategies, 0, False, 0
            results.append((scores, bucket, error))
            engine_cycles.append(cycles)
        sums = [sum(r[0][s] for r in results) for s in range(self.strategies)]
        winner = max(range(self.strategies), key=lambda s: (sums[s], -s))
        decider = max(range(self.trees), key=lambda t: (results[t][0][winner], -t))
        error = any(r[2] for r in results)
        latency = 1 + max(engine_cycles) + 3
        if error:
            self.image_error = True
            self.error_events += 1
        vote = {
            "winner": winner,
            "sums": sums,
            "bucket": results[decider][1],
            "error": int(error),
            "latency": latency,
        }
        return vote, engine_cycles
