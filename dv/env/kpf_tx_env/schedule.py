from kpf_model.tx_framer import BLOCK_ADVANCE


def advance_edge(model, phy, number):
    """Edge of advance `number` of a PHY.

    This and the functions below hold while lane 0 of the PHY stays ready,
    so that the PHY advances at every edge from the current cycle on.
    """
    return model.cycle + number - (phy.advances + 1)


def take_edge(model, phy, frame, position):
    """Edge at which the PHY's slots take block `position` of frame `frame`."""
    return advance_edge(model, phy, phy.run.first_word(frame, position) + BLOCK_ADVANCE)


def payload_takes_before(model, phy, edge):
    """Payload blocks the PHY takes from the current cycle up to the edge before `edge`."""
    run = phy.run
    frame, position = phy.next_frame, phy.next_block
    count = 0
    while take_edge(model, phy, frame, position) < edge:
        count += position > 0
        position += 1
        if position == run.blocks:
            frame, position = frame + 1, 0
    return count


class UnderrunWindow:
    """blk_valid_i of a slot, low so that the FIFO runs empty exactly at the take of block `first`.

    Valid stays low until the take of block `last`, so every payload block
    from `first` to `last` is a replacement block. Blocks are given as
    (frame, position) and must lie ahead of the PHY's start.
    """

    def __init__(self, model, slot, first, last=None):
        self.model = model
        self.slot = model.slots[slot]
        self.first = first
        self.last = last or first
        self.done = False
        self.low_from = None

    def __call__(self, cycle):
        if self.done:
            return 1
        slot = self.slot
        phy = slot.phy
        if phy is None or phy.run.start is None or cycle <= phy.run.start:
            return 1
        first_edge = take_edge(self.model, phy, *self.first)
        if cycle < first_edge:
            if self.low_from is None and len(slot.fifo) < payload_takes_before(self.model, phy, first_edge):
                return 1
            if self.low_from is None:
                self.low_from = cycle
            return 0
        if cycle < take_edge(self.model, phy, *self.last):
            return 0
        self.done = True
        return 1
