import pyuvm

from kpf_tx_env.base_test import group
from test_tx_slip import Slip


@pyuvm.test()
class TxCovSlipSecond400G(Slip):
    """Lane 0 of the second PHY of 2 x 400G held in traffic, so the alarm comes from the PHY homed at slice 4."""

    seed = 8611
    cfg = group(0, 2, 2, 0)
    phy = 1
