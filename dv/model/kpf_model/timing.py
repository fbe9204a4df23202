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


def block_time(plans, tx, instance, frame, position):
    _, stream_bit = block_last_bit(tx, instance, frame, position)
    phy = instance // tx.cfg.k
    return max(bit_cycle(plan, stream_bit) for plan in phy_plans(plans, tx, phy))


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
