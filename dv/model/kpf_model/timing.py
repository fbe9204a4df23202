import collections

from .format import BLOCK_BITS, MARKER_BITS, SYMBOL_BITS, period_bits
from .line import bit_cycle, phy_plans


def block_last_bit(tx, instance, frame, position):
    # group lane and lane stream bit that carry the last bit of a block
    last = position * BLOCK_BITS + BLOCK_BITS - 1
    symbol, bit = divmod(last, SYMBOL_BITS)
    payload_symbol, row = divmod(symbol, 4)
    phy, q = divmod(instance, tx.cfg.k)
    lane = tx.cfg.lane_of(phy, q, row)
    stream_bit = frame * period_bits(tx.m) + MARKER_BITS + SYMBOL_BITS * payload_symbol + bit
    return lane, stream_bit


def plan_of(plans, tx, lane):
    return next(p for p in plans if p.group is tx and p.lane == lane and not p.prbs)


def block_input_cycle(plans, tx, instance, frame, position, driver=None):
    lane, stream_bit = block_last_bit(tx, instance, frame, position)
    plan = plan_of(plans, tx, lane)
    if driver is None:
        return bit_cycle(plan, stream_bit)
    return driver.word_cycle(plan.physical, bit_cycle(plan, stream_bit))


def last_bit_time(plans, tx, instance, frame, position):
    """Cycle in which the PHY's latest lane presents the word with the block's last bit."""
    _, stream_bit = block_last_bit(tx, instance, frame, position)
    phy = instance // tx.cfg.k
    return max(bit_cycle(plan, stream_bit) for plan in phy_plans(plans, tx, phy))


# Chains of block times per instance and frame, most recent last, keyed by
# the delays and offsets of the PHY's lanes, which are all the times depend on.
# Each entry keeps its transmitter, so its id stays its own while it is kept.
CHAINS = collections.OrderedDict()
CHAINS_KEPT = 256


def block_time(plans, tx, instance, frame, position):
    """Time of a block: the cycle of its last bit, or the cycle after the block before it.

    The last bits of two blocks can lie in one lane word when they are on
    different lanes, and a port presents one block a cycle. The OH block starts
    each chain, since the marker puts two lane words before it.
    """
    lanes = tuple((plan.delay, plan.offset) for plan in phy_plans(plans, tx, instance // tx.cfg.k))
    key = (id(tx), instance, frame, lanes)
    entry = CHAINS.get(key)
    if entry is None or entry[0] is not tx:
        entry = (tx, [])
        CHAINS[key] = entry
        while len(CHAINS) > CHAINS_KEPT:
            CHAINS.popitem(last=False)
    CHAINS.move_to_end(key)
    times = entry[1]
    while len(times) <= position:
        raw = last_bit_time(plans, tx, instance, frame, len(times))
        times.append(raw if not times else max(raw, times[-1] + 1))
    return times[position]


def latency(output_cycle, input_cycle, dec_latency):
    return output_cycle - input_cycle - dec_latency


def instance_lag(plans, tx, target_frame, limit=4096):
    instances = range(tx.cfg.instances)
    times = {i: block_time(plans, tx, i, target_frame, 0) for i in instances}
    leading = min(instances, key=lambda i: times[i])
    last_time = max(times.values())
    per_frame = tx.blocks_per_frame
    lag = 0
    while lag < limit:
        frame, position = divmod(target_frame * per_frame + lag, per_frame)
        if block_time(plans, tx, leading, frame, position) >= last_time:
            break
        lag += 1
    return lag


def target_frame(tx, target_mfas, after=0):
    return next(f for f in range(after, tx.frames) if tx.mfas(f) == target_mfas)
