"""Reference model of wci_arb, written from the interface specification, section Strategy arbiter."""

BUCKETS = 16
HELD_MAX = 0xFFFF
COUNT_MAX = 15
BLEND_FULL = 256


class ArbConfig:
    def __init__(self, margin=2, confirm=3, crossfade=16, dwell=250, refill=500, depth=2,
                 override_enable=0, override_strategy=0, fallback=0):
        self.margin = margin
        self.confirm = confirm
        self.crossfade = crossfade
        self.dwell = dwell
        self.refill = refill
        self.depth = depth
        self.override_enable = override_enable
        self.override_strategy = override_strategy
        self.fallback = fallback

    def words(self):
        word0 = self.margin & 0x3F | (self.confirm & 0xF) << 8 | (self.crossfade & 0xFF) << 16
        word1 = self.dwell & 0xFFFF | (self.refill & 0xFFFF) << 16
        word2 = (self.depth & 0xF | (self.override_enable & 1) << 8
                 | (self.override_strategy & 7) << 12 | (self.fallback & 7) << 16)
        return word0, word1, word2


class ArbModel:
    def __init__(self, strategies):
        self.strategies = strategies
        self.active = 0
        self.previous = 0
        self.fading = 0
        self.blend = BLEND_FULL
        self.held = 0
        self.k = 0
        self.fade_end = False
        self.next_blend = 0
        self.request = None
        self.count = 0
        self.tokens = [0] * BUCKETS
        self.refill = 0
        self.pending = None
        self.voted = False
        self.switches = 0
        self.tree_switches = 0
        # decision outcomes seen, for the generator's coverage check
        self.seen = set()

    def strategy(self):
        return self.active, self.previous, self.fading, self.blend

    def frame_start(self, cfg):
        # strategy
        if self.pending is not None:
            target, fade_on = self.pending
            self.previous = self.active
            self.active = target
            self.held = 1
            self.k = 0
            self.fading = int(fade_on)
            self.blend = 0 if fade_on else BLEND_FULL
            self.pending = None
            self.switches += 1
        else:
            self.held = min(self.held + 1, HELD_MAX)
            if self.fading:
                self.k += 1
                if self.fade_end:
                    self.fading = 0
                    self.blend = BLEND_FULL
                else:
                    self.blend = self.next_blend

        # refill
        if self.refill + 1 >= cfg.refill:
            self.refill = 0
            self.tokens = [t + 1 if t < cfg.depth else t for t in self.tokens]
        else:
            self.refill += 1

        self.voted = False

        # crossfade step
        if self.fading:
            self.fade_end = self.k + 1 >= cfg.crossfade
            if not self.fade_end:
                self.next_blend = (256 * (self.k + 1)) // cfg.crossfade

    def can_vote(self):
        return not self.voted

    def vote(self, cfg, winner, sums, bucket, error, image_error):
        assert not self.voted
        mask = self.strategies - 1

        # request
        kind = None
        wanted = None
        if cfg.override_enable:
            kind, wanted = "override", cfg.override_strategy & mask
        elif image_error or error:
            kind, wanted = "fallback", cfg.fallback & mask
        elif winner != self.active and sums[winner] >= sums[self.active] + cfg.margin:
            kind, wanted = "tree", winner
        if wanted == self.active:
            kind, wanted = None, None

        # confirmation
        if kind is None:
            self.request, self.count = None, 0
        elif self.request == wanted:
            self.count = min(self.count + 1, COUNT_MAX)
        else:
            self.request, self.count = wanted, 1

        # decision
        dwell = max(cfg.dwell, cfg.crossfade)
        switch = False
        if kind == "tree":
            switch = (self.held >= dwell and self.count >= cfg.confirm
                      and self.tokens[bucket] >= 1)
        elif kind is not None:
            switch = self.held >= dwell

        if kind is not None:
            if switch:
                self.seen.add(kind + " switch")
                if self.held == dwell:
                    self.seen.add("switch at the dwell boundary")
            elif self.held < dwell:
                self.seen.add(kind + " held by dwell")
            elif kind == "tree" and self.count < cfg.confirm:
                self.seen.add("tree held by confirmation")
            elif kind == "tree":
                self.seen.add("tree held by empty bucket")

        # switch
        if switch:
            self.pending = (wanted, cfg.crossfade != 0)
            self.request, self.count = None, 0
            if kind == "tree":
                self.tokens[bucket] -= 1
                self.tree_switches += 1

        self.voted = True
        return switch
