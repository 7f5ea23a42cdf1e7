from cvy_frames import CanFrame
from cvy_model import (IRQ_DROP_LOGGED, IRQ_LOG_OVERFLOW, LOG_DEPTH, REG_IRQ_STATUS, REG_LOG_COUNT,
                       REG_LOG_ENTRY0, REG_LOG_ENTRY1, REG_LOG_POP, RSN_EGR_FULL, RSN_NO_ROUTE,
                       RSN_RX_ERROR, TBL_TGT_DEFAULT, CvyModel)
from cvy_tables import Action
from test_model import write_entry


def no_route(model, bus, stamp):
    return model.can_ingress(bus, CanFrame(0x10 + bus, 0, 0, 0, 0, 1, b"\x01", stamp=stamp), end=stamp)


def test_entries_in_order_with_fields():
    model = CvyModel()
    write_entry(model, TBL_TGT_DEFAULT, 4, 0, Action(dest=0, state_idx=77))
    no_route(model, 3, 100)
    no_route(model, 4, 200)
    model.can_ingress(5, CanFrame(0x1, 0, 0, 0, 0, 1, b"\x01", beats=2, stamp=300))
    model.tx_drop(17, earliest=400)
    assert model.read(REG_LOG_COUNT)[0] == 4
    assert model.irq_status & (IRQ_DROP_LOGGED | IRQ_LOG_OVERFLOW) == IRQ_DROP_LOGGED
    expected = [(RSN_NO_ROUTE, 3, 0), (RSN_NO_ROUTE, 4, 77), (RSN_RX_ERROR, 5, 0), (RSN_EGR_FULL, 17, 0)]
    for reason, source, state_idx in expected:
        model.write(REG_LOG_POP, 0)
        entry = model.read(REG_LOG_ENTRY0)[0]
        assert entry == 1 | reason << 4 | source << 8 | state_idx << 16
    assert model.read(REG_LOG_COUNT)[0] == 0
    model.write(REG_LOG_POP, 0)
    assert model.read(REG_LOG_ENTRY0)[0] == 0 and model.read(REG_LOG_ENTRY1)[0] == 0


def test_rx_error_may_carry_the_found_state():
    model = CvyModel()
    write_entry(model, TBL_TGT_DEFAULT, 5, 0, Action(dest=1, state_idx=9))
    model.can_ingress(5, CanFrame(0x1, 0, 0, 0, 0, 1, b"\x01", beats=2, stamp=300))
    assert model.drops[-1].state_idx == (0, 9)


def test_full_log_replaces_the_oldest():
    model = CvyModel()
    for number in range(LOG_DEPTH + 5):
        no_route(model, number % 16, number)
    assert model.read(REG_LOG_COUNT)[0] == LOG_DEPTH
    assert model.irq_status & IRQ_LOG_OVERFLOW
    model.write(REG_LOG_POP, 0)
    assert model.read(REG_LOG_ENTRY0)[0] >> 8 & 0x1F == 5
    model.write(REG_IRQ_STATUS, IRQ_LOG_OVERFLOW)
    assert model.irq_status & (IRQ_DROP_LOGGED | IRQ_LOG_OVERFLOW) == IRQ_DROP_LOGGED
