class ResetSync:
    """One reset synchronizer, stepped with the level sampled at each edge.

    flag and internal are the block flag and the internal reset as they
    stand after the last edge. The first flop only samples the input, and
    the rest acts on its output one edge later. With L0 the first low
    sample, the flag is set at L0 + 1 and the internal reset asserts at
    L0 + 2, also when the input is high again by then. The internal reset is
    removed after the third high sample and the flag after the fourth.
    Everything starts set, as after power-on with the input held low.
    went_low and flag_cleared tell whether the last edge took L0 or cleared
    the flag.
    """

    def __init__(self):
        self.sampled = 0                 # first flop
        self.low = True
        self.flag = True
        self.internal = True
        self.high_edges = 0
        self.assert_due = False
        self.went_low = False
        self.flag_cleared = False

    def edge(self, level):
        """Take one edge. Returns "asserted" or "released" when the internal reset changed at it, else None."""
        change = None
        self.went_low = self.flag_cleared = False
        if self.assert_due:
            self.assert_due = False
            self.internal = True
            change = "asserted"
        level, self.sampled = self.sampled, int(bool(level))
        if not level:
            if not self.low:
                self.went_low = True
                self.flag = True
                self.assert_due = not self.internal
            self.low = True
            self.high_edges = 0
        elif self.low or self.high_edges:
            self.low = False
            self.high_edges += 1
            if self.high_edges == 2:
                self.internal = False
                change = "released"
            elif self.high_edges == 3:
                self.flag = False
                self.flag_cleared = True
                self.high_edges = 0
        return change
