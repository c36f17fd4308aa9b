# Reference model self-tests

from atc_defs import (
    RESP_OKAY,
    RESP_SLVERR,
    Completion,
    Csr,
    Descriptor,
    Opcode,
    Reason,
    RegionCsr,
    Status,
    cmd_prod_legal,
    cpl_cons_legal,
    prefix_key_mask,
    region_cfg_word,
    region_csr,
)
from atc_model import AtcModel, Plan
from atc_ordering import OrderingChecker

ROUTE, ACL = 0, 1


def make_model():
    model = AtcModel()
    setup = [
        (ROUTE, 0, 64, 32, False, 0xD0, 0xF0),
        (ACL, 64, 16, 104, True, 0xD1, 0xF1),
    ]
    for region, base, size, width, acl, default, fail in setup:
        for reg, value in (
            (RegionCsr.BASE, base),
            (RegionCsr.SIZE, size),
            (RegionCsr.DEFAULT_ACTION, default),
            (RegionCsr.FAIL_ACTION, fail),
            (RegionCsr.CFG, region_cfg_word(True, acl, width)),
        ):
            assert model.csr_write(region_csr(region, reg), value, RESP_OKAY) == []
    return model


def run(model, desc, slot=0, reason=Reason.OK, index=0, start=None, end=None, **fields):
    cpl = Completion(index=index, opcode=desc.opcode, reason=reason, handle=desc.handle, slot=slot)
    for name, value in fields.items():
        setattr(cpl, name, value)
    return model.step(desc, cpl, index, start=start, end=end)


def route(handle, prefix, length, action, width=32, table=ROUTE):
    key, mask = prefix_key_mask(width, prefix, length)
    return Descriptor.insert(table, handle, key, mask, action)


def test_route_longest_prefix_match():
    model = make_model()
    assert run(model, route(1, 0x0A, 8, 0x100), slot=60) == []
    assert run(model, route(2, 0x0A01, 16, 0x200), slot=40) == []
    assert run(model, route(3, 0x0A0102, 24, 0x300), slot=20) == []
    assert model.ordering_errors(ROUTE) == []
    cases = {
        0x0A010203: (1, 0x300, 20),
        0x0A01FF00: (1, 0x200, 40),
        0x0AFF0000: (1, 0x100, 60),
        0x0B000000: (0, 0xD0, 0),
        (1 << 100) | 0x0A010203: (1, 0x300, 20),
    }
    for key, (hit, action, slot) in cases.items():
        assert model.expect_lookup(ROUTE, key) == {(hit, action, Status.OK, slot)}

    # Wrong placement below a descendant
    errors = run(model, route(4, 0x0A0, 12, 0x400), slot=30)
    assert any("ordering" in e for e in errors)


def test_lookup_status_selection():
    model = make_model()
    assert run(model, route(1, 0x0A, 8, 0x100), slot=10) == []
    key = 0x0A000001
    assert model.expect_lookup(5, key) == {(0, 0, Status.NO_TABLE, 0)}
    assert model.expect_lookup(ROUTE, key, parity_ok=False) == {(0, 0xF0, Status.KEY_PARITY, 0)}
    assert model.expect_lookup(ROUTE, key, device_error=True) == {
        (0, 0xF0, Status.DEVICE_ERROR, 0)
    }
    assert model.expect_lookup(ROUTE, key, ecc=True) == {(0, 0xF0, Status.ECC, 0)}
    assert model.expect_lookup(ROUTE, 0x0B000000, ecc=True) == {(0, 0xD0, Status.OK, 0)}
    model.set_region_flags(ROUTE, fail_closed=True)
    assert model.expect_lookup(ROUTE, key, device_error=True) == {
        (0, 0xF0, Status.FAIL_CLOSED, 0)
    }
    model.set_region_flags(ROUTE, fail_closed=False, flush_active=True)
    assert model.expect_lookup(ROUTE, key) == {(0, 0xD0, Status.OK, 0)}
    model.csr_write(Csr.GLOBAL_FAIL_ACTION, 0xEE, RESP_OKAY)
    assert model.expect_lookup(7, key, parity_ok=False) == {(0, 0xEE, Status.NO_TABLE, 0)}


def test_acl_ties_accept_any():
    model = make_model()
    wide = (1 << 104) - 1
    assert run(model, Descriptor.insert(ACL, 10, 0x1200, 0xFF00, 0xA, priority=5), slot=70) == []
    assert run(model, Descriptor.insert(ACL, 11, 0x0034, 0x00FF, 0xB, priority=5), slot=71) == []
    assert run(model, Descriptor.insert(ACL, 12, 0, 0, 0xC, priority=9), slot=75) == []
    options = model.expect_lookup(ACL, 0x1234)
    assert {(o.hit, o.action) for o in options} == {(1, 0xA), (1, 0xB)}
    assert {(o.hit, o.action) for o in model.expect_lookup(ACL, 0x5678)} == {(1, 0xC)}
    assert run(model, Descriptor.insert(ACL, 13, 0x1234, wide, 0xD, priority=1), slot=65) == []
    assert {(o.hit, o.action) for o in model.expect_lookup(ACL, 0x1234)} == {(1, 0xD)}

    # Priority 7 must sit between slots 71 and 75
    errors = run(model, Descriptor.insert(ACL, 14, 0, 0, 0xE, priority=7), slot=76)
    assert any("ordering" in e for e in errors)


def test_reason_precedence_and_no_change():
    model = make_model()
    assert run(model, route(1, 0x0A, 8, 0x100), slot=10) == []
    assert run(model, Descriptor.insert(ACL, 2, 0x5, 0xF, 0x2, priority=3), slot=64) == []
    versions = len(model.versions)

    def reasons(desc, **kwargs):
        return model.expected_reasons(desc, **kwargs)

    good = route(3, 0x0B, 8, 0x300)
    assert reasons(good) == {Reason.OK}
    assert reasons(good, fetch_error=True) == {Reason.FETCH_ERROR}
    assert reasons(good.copy().set_bit(0, 0, 0).set_bit(0, 3)) == {Reason.UNKNOWN_OPCODE}
    assert reasons(good.copy().set_bit(4, 40)) == {Reason.RESERVED_BITS}
    assert reasons(Descriptor.build(Opcode.DELETE, ROUTE, 1, priority=1)) == {
        Reason.RESERVED_BITS
    }
    assert reasons(Descriptor.build(Opcode.FENCE, table=1)) == {Reason.RESERVED_BITS}
    assert reasons(Descriptor.build(Opcode.DELETE, 9, 5000)) == {Reason.TABLE_INVALID}
    assert reasons(Descriptor.build(Opcode.DELETE, 3, 5000)) == {Reason.HANDLE_RANGE}
    assert reasons(Descriptor.insert(3, 1, 1, 0, 0)) == {Reason.TABLE_INVALID}
    assert reasons(Descriptor.insert(ROUTE, 1, 1 << 40, 0, 0)) == {Reason.PREFIX_TOO_LONG}
    assert reasons(Descriptor.insert(ROUTE, 1, 1, 0x0F0F0000, 0)) == {Reason.MASK_NONCONTIG}
    assert reasons(Descriptor.insert(ROUTE, 1, 1, 0xFF000000, 0)) == {Reason.KEY_OUTSIDE_MASK}
    assert reasons(route(1, 0x0C, 8, 0)) == {Reason.DUPLICATE_HANDLE}
    assert reasons(route(2, 0x0C, 8, 0)) == {Reason.DUPLICATE_HANDLE}
    assert reasons(route(9, 0x0A, 8, 0x900)) == {Reason.DUPLICATE_PREFIX}
    assert reasons(Descriptor.insert(ACL, 9, 0x5, 0xF, 0x2, priority=3)) == {Reason.OK}
    assert reasons(Descriptor.delete(ROUTE, 2)) == {Reason.HANDLE_REGION}
    assert reasons(Descriptor.read(ACL, 1)) == {Reason.HANDLE_REGION}
    assert reasons(Descriptor.modify(ROUTE, 77, 1)) == {Reason.UNKNOWN_HANDLE}
    assert reasons(Descriptor.flush(ROUTE)) == {Reason.OK}
    assert reasons(Descriptor.flush(3)) == {Reason.TABLE_INVALID}
    assert reasons(Descriptor.fence()) == {Reason.OK}

    # Rejections leave the table as it was
    assert run(model, route(9, 0x0A, 8, 0x900), reason=Reason.DUPLICATE_PREFIX) == []
    assert run(model, Descriptor.delete(ROUTE, 2), reason=Reason.HANDLE_REGION) == []
    assert len(model.versions) == versions
    assert model.expect_lookup(ROUTE, 0x0A000000) == {(1, 0x100, Status.OK, 10)}

    # A wrong reason is reported
    assert run(model, Descriptor.delete(ROUTE, 2), reason=Reason.OK, slot=64)


def add_route_region(model, region, base, size):
    for reg, value in (
        (RegionCsr.BASE, base),
        (RegionCsr.SIZE, size),
        (RegionCsr.DEFAULT_ACTION, 0xD0 + region),
        (RegionCsr.FAIL_ACTION, 0xF0 + region),
        (RegionCsr.CFG, region_cfg_word(True, False, 32)),
    ):
        assert model.csr_write(region_csr(region, reg), value, RESP_OKAY) == []


def slots_of(model, region):
    return {rule.handle: rule.slot for rule in model.rules[region].values()}


def test_region_full_and_moves():
    model = make_model()

    # ACL: bands 0..6 at 64..70, a hole at 71, bands 7..13 at 72..78, a hole at 79
    for i in range(14):
        slot = 64 + i + (i >= 7)
        assert run(model, Descriptor.insert(ACL, 100 + i, 0, 0, i, priority=i), slot=slot) == []
    tied = Descriptor.insert(ACL, 200, 0, 0, 0x200, priority=3)
    assert model.expected_reasons(tied) == {Reason.OK}
    free, plans, chain = model.insert_plans(ACL, tied)
    assert free == [] and chain == 13
    assert plans == [Plan(68, ((70, 71), (69, 70), (68, 69)), "up")]

    # A wrong move count or slot is reported, the planned one accepted
    probe = make_model()
    for i in range(14):
        run(probe, Descriptor.insert(ACL, 100 + i, 0, 0, i, priority=i), slot=64 + i + (i >= 7))
    assert any("moves 2" in e for e in run(probe, tied, slot=68, moves=2))
    assert run(model, tied, slot=68, moves=3) == []
    assert slots_of(model, ACL)[104] == 69 and slots_of(model, ACL)[106] == 71
    assert model.ordering_errors(ACL) == []

    # One band up beats five bands down
    late = Descriptor.insert(ACL, 201, 0, 0, 0x201, priority=12)
    _, plans, _ = model.insert_plans(ACL, late)
    assert plans == [Plan(78, ((78, 79),), "up")]
    assert run(model, late, slot=78, moves=1) == []
    assert model.expected_reasons(Descriptor.insert(ACL, 202, 0, 0, 1, priority=30)) == {
        Reason.REGION_FULL
    }

    # Route upward: /24, /16 and /8 shift up into the free slot 5
    assert run(model, route(1, 0x0B000001, 32, 1), slot=0) == []
    assert run(model, route(2, 0x0A0102, 24, 2), slot=1) == []
    assert run(model, route(3, 0x0A01, 16, 3), slot=2) == []
    assert run(model, route(4, 0x0A, 8, 4), slot=3) == []
    assert run(model, route(5, 0x0C, 8, 5), slot=4) == []
    host = route(6, 0x0A010203, 32, 6)
    assert model.expected_reasons(host) == {Reason.OK}
    _, plans, chain = model.insert_plans(ROUTE, host)
    assert chain == 3
    assert plans == [Plan(1, ((3, 5), (2, 3), (1, 2)), "up")]
    assert run(model, host, slot=1, moves=3) == []
    assert slots_of(model, ROUTE) == {1: 0, 2: 2, 3: 3, 4: 5, 5: 4, 6: 1}
    assert model.ordering_errors(ROUTE) == []

    # Route downward: the max-descendant chain shifts down into slot 80
    add_route_region(model, 2, 80, 6)
    key = 0x0A010203
    model.set_key_pool([(2, key)])
    for handle, (prefix, length, slot) in enumerate(
        [(0x0A, 8, 85), (0x0A01, 16, 84), (0x0A0102, 24, 83), (0x0B, 8, 81), (0x0C, 8, 82)]
    ):
        assert run(model, route(20 + handle, prefix, length, 0x20 + handle, table=2),
                   slot=slot) == []
    top = route(30, 0x0, 4, 0x30, table=2)
    _, plans, _ = model.insert_plans(2, top)
    assert plans == [Plan(85, ((83, 80), (84, 83), (85, 84)), "down")]
    before = len(model.versions) - 1
    assert run(model, top, slot=85, moves=3) == []
    # The table before the move accepts the moved /24 at either slot
    assert {o.slot for o in model.answers[before][(2, key)]} == {83, 80}
    assert {o.slot for o in model.answers[-1][(2, key)]} == {80}
    # A key outside the answer cache gets both slots as well
    assert {o.slot for o in model.answer(before, 2, 0x0A01FF00)} == {84, 83}
    assert model.expected_reasons(route(31, 0x0D, 8, 1, table=2)) == {Reason.REGION_FULL}

    # A tie: one move up or one move down, either is accepted
    for slot in (92, 91):
        tie = make_model()
        add_route_region(tie, 3, 90, 4)
        assert run(tie, route(40, 0x0A0102, 24, 1, table=3), slot=91) == []
        assert run(tie, route(41, 0x0A, 8, 2, table=3), slot=92) == []
        middle = route(42, 0x0A01, 16, 3, table=3)
        _, plans, _ = tie.insert_plans(3, middle)
        assert {p.direction for p in plans} == {"up", "down"}
        assert run(tie, middle, slot=slot, moves=1) == []
        assert tie.ordering_errors(3) == []

    # A failed insert keeps the moves it finished and adds no rule
    failed = make_model()
    add_route_region(failed, 2, 80, 6)
    for handle, (prefix, length, slot) in enumerate(
        [(0x0A, 8, 85), (0x0A01, 16, 84), (0x0A0102, 24, 83), (0x0B, 8, 81), (0x0C, 8, 82)]
    ):
        run(failed, route(20 + handle, prefix, length, 0x20 + handle, table=2), slot=slot)
    cpl = Completion(opcode=top.opcode, reason=Reason.DEVICE_ERROR, handle=top.handle, moves=2)
    assert failed.step(top, cpl, 0, device_fault=True) == []
    assert slots_of(failed, 2) == {20: 85, 21: 83, 22: 80, 23: 81, 24: 82}
    assert failed.rule_by_handle(30) is None
    stats = model.move_stats()
    assert stats[:4] == (len(model.inserts), 10, 3, 13) and stats[4] == []


def test_read_and_modify_fields():
    model = make_model()
    desc = Descriptor.insert(ACL, 7, 0xAB, 0xFF, 0x77, priority=4)
    assert run(model, desc, slot=66) == []
    assert run(model, Descriptor.read(ACL, 7), slot=66, priority=4, action=0x77, key=0xAB,
               mask=0xFF) == []
    assert run(model, Descriptor.read(ACL, 7), slot=66, priority=4, action=0x78, key=0xAB,
               mask=0xFF)
    assert run(model, Descriptor.modify(ACL, 7, 0x99), slot=66) == []
    assert {(o.action) for o in model.expect_lookup(ACL, 0xAB)} == {0x99}


def test_ordering_checker_catches_stale_answer():
    model = make_model()
    key = 0x0A000001
    model.set_key_pool([(ROUTE, key)])
    assert run(model, route(1, 0x0A, 8, 0x100), slot=10, start=100, end=200) == []
    checker = OrderingChecker(model)
    miss = (0, 0xD0, Status.OK, 0)
    hit = (1, 0x100, Status.OK, 10)
    checker.add_result(90, ROUTE, key, *miss)
    checker.add_result(120, ROUTE, key, *miss)
    checker.add_result(130, ROUTE, key, *hit)
    checker.add_result(140, ROUTE, key, *hit)
    checker.add_result(210, ROUTE, key, *hit)
    assert checker.check() == []

    # Old table seen after the new one
    checker.add_result(150, ROUTE, key, *miss)
    checker.position = 0
    checker.current = 0
    errors = checker.check()
    assert len(errors) == 1 and "already saw" in errors[0]

    # New table seen before the command started, old one after it ended
    early = OrderingChecker(model)
    early.add_result(99, ROUTE, key, *hit)
    early.add_result(201, ROUTE, key, *miss)
    assert len(early.check()) == 2

    # A third answer and a wrong slot are both caught
    third = OrderingChecker(model)
    third.add_result(150, ROUTE, key, 1, 0x555, Status.OK, 10)
    third.add_result(250, ROUTE, key, 1, 0x100, Status.OK, 11)
    assert len(third.check()) == 2


def test_modify_window_allows_either_then_only_new():
    model = make_model()
    key = 0x0A000001
    model.set_key_pool([(ROUTE, key)])
    assert run(model, route(1, 0x0A, 8, 0x100), slot=10, start=0, end=50) == []
    assert run(model, Descriptor.modify(ROUTE, 1, 0x200), slot=10, start=100, end=300) == []
    checker = OrderingChecker(model)
    for cycle, action in ((99, 0x100), (150, 0x100), (151, 0x200), (299, 0x200), (301, 0x200)):
        checker.add_result(cycle, ROUTE, key, 1, action, Status.OK, 10)
    assert checker.check() == []
    checker.add_result(152, ROUTE, key, 1, 0x100, Status.OK, 10)
    checker.position, checker.current = 0, 0
    assert len(checker.check()) == 1


def test_region_csr_rules():
    model = make_model()
    assert run(model, route(1, 0x0A, 8, 0x100), slot=10) == []
    cfg = region_csr(ROUTE, RegionCsr.CFG)
    assert model.csr_write_responses(cfg, region_cfg_word(False, False, 32)) == {RESP_SLVERR}
    assert model.csr_write_responses(cfg, region_cfg_word(True, True, 32)) == {RESP_SLVERR}
    assert model.csr_write_responses(region_csr(ROUTE, RegionCsr.BASE), 5) == {RESP_SLVERR}
    acl_cfg = region_csr(ACL, RegionCsr.CFG)
    assert model.csr_write_responses(acl_cfg, region_cfg_word(False, True, 104),
                                     exec_may_hold=True) == {RESP_OKAY, RESP_SLVERR}
    assert model.csr_write(acl_cfg, region_cfg_word(False, True, 104), RESP_OKAY) == []
    assert model.csr_write(region_csr(ACL, RegionCsr.BASE), 32, RESP_OKAY) == []
    assert model.csr_write_responses(acl_cfg, region_cfg_word(True, True, 104)) == {RESP_SLVERR}
    assert model.csr_write_responses(acl_cfg, region_cfg_word(True, False, 129)) == {RESP_SLVERR}
    assert model.csr_write_responses(acl_cfg, region_cfg_word(True, True, 141)) == {RESP_SLVERR}
    assert model.csr_write(region_csr(ACL, RegionCsr.BASE), 100, RESP_OKAY) == []
    assert model.csr_write_responses(acl_cfg, region_cfg_word(True, True, 140)) == {RESP_OKAY}
    assert model.csr_write_responses(Csr.DEVICE_LATENCY, 1) == {RESP_SLVERR}
    assert model.csr_write_responses(Csr.DEVICE_LATENCY, 2) == {RESP_OKAY}
    model.csr_write(Csr.CTRL, 1, RESP_OKAY)
    assert model.csr_write_responses(Csr.DEVICE_LATENCY, 8) == {RESP_SLVERR}
    assert model.csr_write_responses(region_csr(ROUTE, RegionCsr.BASE), 0) == {RESP_SLVERR}
    assert model.csr_write_responses(region_csr(ROUTE, RegionCsr.SIZE), 64) == {RESP_SLVERR}


def test_ring_register_rules():
    model = make_model()
    for register in (Csr.CMD_LOG2_SIZE, Csr.CPL_LOG2_SIZE):
        for value in (0, 3, 13, 15):
            assert model.csr_write_responses(register, value) == {RESP_SLVERR}
        for value in (4, 12):
            assert model.csr_write_responses(register, value) == {RESP_OKAY}
    assert model.csr_write(Csr.CTRL, 0x3, RESP_OKAY) == []
    for register in (Csr.CMD_BASE_LO, Csr.CMD_BASE_HI, Csr.CMD_LOG2_SIZE):
        assert model.csr_write_responses(register, 5) == {RESP_SLVERR}
    for register in (Csr.CPL_BASE_LO, Csr.CPL_BASE_HI):
        assert model.csr_write_responses(register, 0x40) == {RESP_OKAY}
    assert model.csr_write(Csr.CTRL, 0x4, RESP_OKAY) == []
    assert model.started
    assert model.csr_write_responses(Csr.CMD_LOG2_SIZE, 6) == {RESP_OKAY}
    assert model.csr_write_responses(Csr.CPL_BASE_LO, 0x40) == {RESP_SLVERR}


def test_ring_index_rules():
    size = 16
    assert cmd_prod_legal(5, 0, 0, size)
    assert cmd_prod_legal(16, 0, 0, size)
    assert not cmd_prod_legal(17, 0, 0, size)
    assert not cmd_prod_legal(3, 5, 0, size)
    assert not cmd_prod_legal(32, 0, 0, size)
    assert cmd_prod_legal(2, 30, 28, size)
    assert cpl_cons_legal(4, 0, 4, size)
    assert cpl_cons_legal(0, 0, 4, size)
    assert not cpl_cons_legal(5, 0, 4, size)
    assert cpl_cons_legal(1, 30, 3, size)
    assert not cpl_cons_legal(29, 30, 3, size)


def test_flush_region_empties_and_recovers():
    model = make_model()
    assert run(model, route(1, 0x0A, 8, 0x100), slot=60) == []
    assert run(model, route(2, 0x0A01, 16, 0x200), slot=40) == []
    assert run(model, Descriptor.insert(ACL, 3, 0x5, 0xF, 0x300, priority=2), slot=70) == []
    model.set_region_flags(ROUTE, degraded=True, fail_closed=True)
    assert model.expected_reasons(Descriptor.delete(ROUTE, 1)) == {Reason.REGION_DEGRADED}
    assert model.expected_reasons(Descriptor.flush(ROUTE)) == {Reason.OK}
    assert model.expected_reasons(Descriptor.flush(ROUTE), device_fault=True) == {
        Reason.OK,
        Reason.DEVICE_ERROR,
    }

    # A clean flush empties the region and clears its flags, the ACL region keeps its rule
    assert run(model, Descriptor.flush(ROUTE), start=100, end=200) == []
    assert model.expect_lookup(ROUTE, 0x0A010000) == {(0, 0xD0, Status.OK, 0)}
    assert not model.regions[ROUTE].degraded and not model.regions[ROUTE].fail_closed
    assert model.rule_by_handle(1) is None and model.rule_by_handle(3) is not None
    assert model.expected_reasons(Descriptor.read(ROUTE, 1)) == {Reason.UNKNOWN_HANDLE}
    assert model.expected_reasons(route(1, 0x0A, 8, 0x100)) == {Reason.OK}

    # A failed flush empties the region and leaves it degraded and fail-closed
    model.set_key_pool([(ROUTE, 0x0B000000)])
    checker = OrderingChecker(model)
    assert run(model, route(4, 0x0B, 8, 0x400), slot=50, start=250, end=260) == []
    flush = Descriptor.flush(ROUTE)
    failed = Completion(opcode=flush.opcode, reason=Reason.DEVICE_ERROR)
    assert model.step(flush, failed, 0, start=300, end=400, device_fault=True) == []
    assert model.expect_lookup(ROUTE, 0x0B000000) == {(0, 0xF0, Status.FAIL_CLOSED, 0)}
    assert model.rule_by_handle(4) is None
    assert model.expected_reasons(route(4, 0x0B, 8, 0x400)) == {Reason.REGION_DEGRADED}

    # Searches see the rule, the flushed miss, then fail-closed, and never go back
    key = 0x0B000000
    checker.add_result(280, ROUTE, key, 1, 0x400, Status.OK, 50)
    checker.add_result(310, ROUTE, key, 0, 0xD0, Status.OK, 0)
    checker.add_result(330, ROUTE, key, 0, 0xF0, Status.FAIL_CLOSED, 0)
    assert checker.check() == []
    checker.add_result(350, ROUTE, key, 0, 0xD0, Status.OK, 0)
    checker.add_result(410, ROUTE, key, 1, 0x400, Status.OK, 50)
    assert len(checker.check()) == 2


def test_move_plans_keep_order_on_random_tables():
    """Every plan the model accepts keeps the ordering invariant, moves at most
    the chain length, and fills the region before REGION_FULL (fixed seed)."""
    import random

    rng = random.Random(5)
    moved = 0
    for trial in range(40):
        model = make_model()
        add_route_region(model, 2, 100, 24)
        handle = 1000
        for step in range(60):
            if rng.random() < 0.5:
                length = rng.choice([0, 2, 4, 6, 8, 10, 12])
                prefix = rng.getrandbits(12) >> (12 - length) if length else 0
                key, mask = prefix_key_mask(32, prefix, length)
                desc = Descriptor.insert(2, handle, key, mask, handle)
                region = 2
            else:
                desc = Descriptor.insert(ACL, handle, 0, 0, handle, priority=rng.randrange(6))
                region = ACL
            reasons = model.expected_reasons(desc)
            if reasons == {Reason.DUPLICATE_PREFIX} or reasons == {Reason.REGION_FULL}:
                if reasons == {Reason.REGION_FULL}:
                    used = model.used_slots(region)
                    cfg = model.regions[region]
                    assert len(used) == cfg.size
                    victim = rng.choice(list(model.rules[region]))
                    assert run(model, Descriptor.delete(region, victim),
                               slot=model.rules[region][victim].slot) == []
                continue
            assert reasons == {Reason.OK}, reasons
            free, plans, chain = model.insert_plans(region, desc)
            if free:
                slot, moves = rng.choice(free), 0
            else:
                plan = rng.choice(plans)
                slot, moves = plan.slot, len(plan.moves)
                assert moves <= chain
            assert run(model, desc, slot=slot, moves=moves) == [], (trial, step)
            assert model.ordering_errors(region) == []
            handle += 1
        moved += model.moves_done
    assert moved > 100, f"only {moved} moves in the random tables"


def test_trie_free_list_set_aside():
    model = make_model()
    slots = {1: 60, 2: 50, 3: 49, 4: 40, 5: 39, 6: 30, 7: 35}
    assert run(model, route(1, 0x0A, 8, 0x100), slot=60) == []
    assert run(model, route(2, 0x0A01, 16, 0x200), slot=50) == []
    assert run(model, route(3, 0x0AC8, 16, 0x300), slot=49) == []
    assert run(model, route(4, 0x0AC801, 24, 0x400), slot=40) == []
    assert run(model, route(5, 0x0AC881, 24, 0x500), slot=39) == []
    assert run(model, route(6, 0xAC1001, 24, 0x600), slot=30) == []
    assert run(model, route(7, 0xAC10, 16, 0x700), slot=35) == []
    model.set_trie_aside()
    probe = route(9, 0x0A0102, 24, 0x900)

    def delete(handle):
        return run(model, Descriptor.delete(ROUTE, handle), slot=slots[handle])

    # Nothing freed: only TRIE_FULL, and an OK completion is a mismatch
    assert model.expected_reasons(probe) == {Reason.TRIE_FULL}
    assert run(model, probe, slot=20) != []

    # Prefixes with rules on both sides free none, one with one side at most one
    for handle in (1, 3, 7):
        assert delete(handle) == []
        assert model.expected_reasons(probe) == {Reason.TRIE_FULL}

    # Each leaf frees one or two nodes
    assert delete(4) == []
    assert model.expected_reasons(probe) == {Reason.TRIE_FULL, Reason.OK}
    assert delete(6) == []
    assert model.expected_reasons(probe) == {Reason.OK}

    # ACL inserts never need a node, and a route region's flush rebuilds the list
    model.set_trie_aside()
    acl = Descriptor.insert(ACL, 20, 0x1, 0xF, 0x20, 3)
    assert model.expected_reasons(acl) == {Reason.OK}
    assert run(model, Descriptor.flush(ROUTE)) == []
    assert model.expected_reasons(probe) == {Reason.OK}
