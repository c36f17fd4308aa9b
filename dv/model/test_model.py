# Reference model self-tests

import copy

from atc_defs import (
    KEY_MASK,
    REGION_STATUS_BATCH_ERROR,
    RESP_OKAY,
    RESP_SLVERR,
    Completion,
    Csr,
    Descriptor,
    Opcode,
    Reason,
    RegionCsr,
    RepairOutcome,
    Status,
    TABLE_MAP_IDENTITY,
    TABLE_MAP_IDENTITY_WORD,
    cmd_prod_legal,
    cpl_cons_legal,
    pack_table_map,
    prefix_key_mask,
    region_cfg_word,
    region_csr,
    swap_entries,
    unpack_table_map,
)
from atc_model import AtcModel, ModelError, Plan, WideCommand
from atc_ordering import OrderingChecker

ROUTE, ACL = 0, 1


def configure_regions(model, setup):
    """Configure and enable each (region, base, size, width, acl, default, fail)."""
    for region, base, size, width, acl, default, fail in setup:
        for reg, value in (
            (RegionCsr.BASE, base),
            (RegionCsr.SIZE, size),
            (RegionCsr.DEFAULT_ACTION, default),
            (RegionCsr.FAIL_ACTION, fail),
            (RegionCsr.CFG, region_cfg_word(True, acl, width)),
        ):
            assert model.csr_write(region_csr(region, reg), value, RESP_OKAY) == []


def make_model():
    model = AtcModel()
    setup = [
        (ROUTE, 0, 64, 32, False, 0xD0, 0xF0),
        (ACL, 64, 16, 104, True, 0xD1, 0xF1),
    ]
    configure_regions(model, setup)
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
    assert reasons(good.copy().set_bit(0, 0, 0).set_bit(0, 4)) == {Reason.UNKNOWN_OPCODE}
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


def test_unsettled_write_fails_closed_only_where_the_rule_may_be_hit():
    model = make_model()
    ancestor = 0x0A000001
    newcomer = 0x0A0B0C0D
    model.set_key_pool([(ROUTE, ancestor), (ROUTE, newcomer), (ROUTE, 0x0B000000)])
    assert run(model, route(1, 0x0A, 8, 0x100), slot=40) == []

    # The INSERT of newcomer/32 at slot 20 fails and is rolled back, with the
    # device holding it from cycle 100 to 119
    key, mask = prefix_key_mask(32, newcomer, 32)
    model.unsettled_write(ROUTE, 20, key, mask, start=100, end=119)
    closed = (0, 0xF0, Status.FAIL_CLOSED, 0)
    before = (1, 0x100, Status.OK, 40)
    checker = OrderingChecker(model)
    for cycle, answer in ((99, before), (100, closed), (110, before), (119, closed),
                          (120, before)):
        checker.add_result(cycle, ROUTE, newcomer, *answer)
    checker.add_result(110, ROUTE, ancestor, *before)
    assert checker.check() == []

    # Fail-closed outside the window, on a key the rule does not match, and
    # the rule's own action are all caught
    strict = OrderingChecker(model)
    strict.add_result(99, ROUTE, newcomer, *closed)
    strict.add_result(120, ROUTE, newcomer, *closed)
    strict.add_result(105, ROUTE, ancestor, *closed)
    strict.add_result(106, ROUTE, 0x0B000000, *closed)
    strict.add_result(107, ROUTE, newcomer, 1, 0x300, Status.OK, 20)
    assert len(strict.check()) == 5

    # A rule that answers below the slot hides it from the device
    assert run(model, route(2, newcomer, 32, 0x200), slot=10, start=0, end=50) == []
    hidden = OrderingChecker(model)
    hidden.add_result(110, ROUTE, newcomer, *closed)
    assert len(hidden.check()) == 1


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


# Double-slot (288-bit) entries

WIDE = 2
WIDE_BASE = 128
WIDE_SIZE = 16
WIDE_FULL = (1 << 280) - 1


def make_wide_model(key_width=280, size=WIDE_SIZE):
    model = make_model()
    for reg, value in (
        (RegionCsr.BASE, WIDE_BASE),
        (RegionCsr.SIZE, size),
        (RegionCsr.DEFAULT_ACTION, 0xD2),
        (RegionCsr.FAIL_ACTION, 0xF2),
        (RegionCsr.CFG, region_cfg_word(True, True, key_width, wide=True)),
    ):
        assert model.csr_write(region_csr(WIDE, reg), value, RESP_OKAY) == []
    return model


def completion(desc, reason=Reason.OK, index=0, slot=0, handle=None, opcode=None, **fields):
    cpl = Completion(index=index, opcode=desc.opcode if opcode is None else opcode, reason=reason,
                     handle=desc.handle if handle is None else handle, slot=slot)
    for name, value in fields.items():
        setattr(cpl, name, value)
    return cpl


def run_wide(model, entries, reason=Reason.OK, slot=0, index=0, moves=0, read=None, start=None,
             end=None, **step_args):
    """Step a wide command and its EXTENSION; returns the errors of both steps."""
    command, extension = entries
    fields = {}
    tail = {}
    if read is not None:
        priority, action, key, mask = read
        fields = dict(priority=priority, action=action, key=key >> 140, mask=mask >> 140)
        tail = dict(key=key & KEY_MASK, mask=mask & KEY_MASK)
    first = model.step(command, completion(command, reason, index, slot, moves=moves, **fields),
                       index, start=start, end=end, **step_args)
    assert first == [], "a wide command is held until its EXTENSION"
    ext_cpl = completion(extension, reason, index + 1, slot, handle=command.handle, moves=moves,
                         **tail)
    return model.step(extension, ext_cpl, index + 1, start=start, end=end, **step_args)


def wide_rule(handle, key, mask, action, priority):
    return Descriptor.wide_insert(WIDE, handle, key & mask, mask, action, priority)


def test_wide_region_cfg_rules():
    model = make_wide_model()
    cfg = region_csr(3, RegionCsr.CFG)

    def enable(base, size, acl, width, wide, want):
        model.csr_write(region_csr(3, RegionCsr.BASE), base, RESP_OKAY)
        model.csr_write(region_csr(3, RegionCsr.SIZE), size, RESP_OKAY)
        assert model.csr_write_responses(cfg, region_cfg_word(True, acl, width, wide)) == {want}, \
            (base, size, acl, width, wide)

    enable(200, 16, False, 32, True, RESP_SLVERR)
    enable(201, 16, True, 280, True, RESP_SLVERR)
    enable(200, 15, True, 280, True, RESP_SLVERR)
    enable(200, 16, True, 0, True, RESP_SLVERR)
    enable(200, 16, True, 281, True, RESP_SLVERR)
    enable(200, 16, True, 280, True, RESP_OKAY)
    enable(200, 16, True, 141, False, RESP_SLVERR)
    enable(201, 15, True, 140, False, RESP_OKAY)
    enable(200, 16, False, 129, False, RESP_SLVERR)

    # KEY_WIDTH is nine bits wide
    assert region_cfg_word(True, True, 280, True) == 0x11807
    assert model.csr_write(cfg, region_cfg_word(True, True, 256, True), RESP_OKAY) == []
    assert model.regions[3].key_width == 256 and model.regions[3].wide

    # While enabled, WIDE, ACL and KEY_WIDTH are fixed
    assert model.csr_write_responses(cfg, region_cfg_word(True, True, 256, False)) == {RESP_SLVERR}
    assert model.csr_write_responses(cfg, region_cfg_word(True, True, 255, True)) == {RESP_SLVERR}
    assert model.csr_write_responses(cfg, region_cfg_word(True, True, 256, True)) == {RESP_OKAY}

    # USED counts two slots for a wide rule, and a disable waits for it to be zero
    wide_cfg = region_csr(WIDE, RegionCsr.CFG)
    assert run_wide(model, wide_rule(1, 5, WIDE_FULL, 0x11, 3), slot=WIDE_BASE + 4) == []
    assert model.region_used(WIDE) == 2
    assert model.csr_write_responses(wide_cfg, region_cfg_word(False, True, 280, True)) == {
        RESP_SLVERR}
    assert model.step(Descriptor.delete(WIDE, 1),
                      completion(Descriptor.delete(WIDE, 1), index=2, slot=WIDE_BASE + 4), 2) == []
    assert model.region_used(WIDE) == 0
    assert model.csr_write(wide_cfg, region_cfg_word(False, True, 280, True), RESP_OKAY) == []


def test_wide_rules_first_match_on_280_bit_keys():
    model = make_wide_model()
    high = 0xABC << 200
    # Deny on the head half only, permit on the full key, a catch-all below
    deny_mask = ((1 << 80) - 1) << 200
    permit_mask = WIDE_FULL
    key = high | 0x1234
    assert run_wide(model, wide_rule(10, key, deny_mask, 0xDE, 2), slot=WIDE_BASE + 2) == []
    assert run_wide(model, wide_rule(11, key, permit_mask, 0x0C, 5), slot=WIDE_BASE + 8,
                    index=2) == []
    assert run_wide(model, wide_rule(12, 0, 0, 0xCA, 9), slot=WIDE_BASE + 14, index=4) == []
    assert model.region_used(WIDE) == 6
    assert model.expect_lookup(WIDE, key) == {(1, 0xDE, Status.OK, WIDE_BASE + 2)}
    assert model.expect_lookup(WIDE, 0x1234) == {(1, 0xCA, Status.OK, WIDE_BASE + 14)}

    # Bits of the tail half decide between rules that share a head
    assert run_wide(model, wide_rule(13, 0x77, (1 << 140) - 1, 0x13, 1), slot=WIDE_BASE,
                    index=6) == []
    assert model.expect_lookup(WIDE, 0x77) == {(1, 0x13, Status.OK, WIDE_BASE)}
    assert model.expect_lookup(WIDE, 0x77 | (1 << 140)) == {(1, 0x13, Status.OK, WIDE_BASE)}
    assert model.expect_lookup(WIDE, 0x78) == {(1, 0xCA, Status.OK, WIDE_BASE + 14)}

    # Equal priorities: either rule
    assert run_wide(model, wide_rule(14, 0x34, (1 << 8) - 1, 0x14, 2), slot=WIDE_BASE + 4,
                    index=8) == []
    assert {(o.action, o.slot) for o in model.expect_lookup(WIDE, key)} == {
        (0xDE, WIDE_BASE + 2), (0x14, WIDE_BASE + 4)}

    # A rule placed at an odd slot, or breaking priority order, is reported
    bad = make_wide_model()
    assert run_wide(bad, wide_rule(1, 0, 0, 1, 3), slot=WIDE_BASE + 3)
    ordered = make_wide_model()
    assert run_wide(ordered, wide_rule(1, 0, 0, 1, 3), slot=WIDE_BASE + 4) == []
    assert any("breaks the ordering" in e
               for e in run_wide(ordered, wide_rule(2, 0, 0, 1, 1), slot=WIDE_BASE + 6))


def test_wide_read_fields_and_delete():
    model = make_wide_model()
    key = (0x5A << 250) | (0x3C << 10)
    mask = (0xFF << 250) | (0xFF << 10)
    assert run_wide(model, wide_rule(7, key, mask, 0x77, 4), slot=WIDE_BASE + 6) == []
    read = (4, 0x77, key, mask)
    assert run_wide(model, Descriptor.wide_read(WIDE, 7), slot=WIDE_BASE + 6, index=2,
                    read=read) == []

    # Halves swapped, or a wrong tail, are caught
    swapped = (4, 0x77, ((key & KEY_MASK) << 140) | (key >> 140), mask)
    assert run_wide(model, Descriptor.wide_read(WIDE, 7), slot=WIDE_BASE + 6, index=4,
                    read=swapped)
    command, extension = Descriptor.wide_read(WIDE, 7)
    model.step(command, completion(command, index=6, slot=WIDE_BASE + 6, priority=4, action=0x77,
                                   key=key >> 140, mask=mask >> 140), 6)
    errors = model.step(extension, completion(extension, index=7, slot=WIDE_BASE + 6, priority=4,
                                              key=key & KEY_MASK, mask=mask & KEY_MASK), 7)
    assert any("priority or action" in e for e in errors)

    # The EXTENSION's completion repeats its command's slot, reason and opcode 7
    command, extension = Descriptor.wide_read(WIDE, 7)
    model.step(command, completion(command, index=8, slot=WIDE_BASE + 6, priority=4, action=0x77,
                                   key=key >> 140, mask=mask >> 140), 8)
    errors = model.step(extension, completion(extension, index=9, slot=WIDE_BASE, key=key & KEY_MASK,
                                              mask=mask & KEY_MASK), 9)
    assert any("EXTENSION slot" in e for e in errors)
    model.step(command, completion(command, index=10, slot=WIDE_BASE + 6, priority=4, action=0x77,
                                   key=key >> 140, mask=mask >> 140), 10)
    errors = model.step(extension, completion(extension, index=11, slot=WIDE_BASE + 6, key=key & KEY_MASK,
                                              mask=mask & KEY_MASK, opcode=Opcode.READ), 11)
    assert any("EXTENSION completion opcode" in e for e in errors)

    # DELETE, MODIFY_ACTION and FLUSH_REGION take one entry
    modify = Descriptor.modify(WIDE, 7, 0x99)
    assert model.step(modify, completion(modify, index=12, slot=WIDE_BASE + 6), 12) == []
    assert model.expect_lookup(WIDE, key) == {(1, 0x99, Status.OK, WIDE_BASE + 6)}
    delete = Descriptor.delete(WIDE, 7)
    assert model.step(delete, completion(delete, index=13, slot=WIDE_BASE + 6), 13) == []
    assert model.expect_lookup(WIDE, key) == {(0, 0xD2, Status.OK, 0)}
    assert model.region_used(WIDE) == 0
    assert model.expected_reasons(Descriptor.read(WIDE, 7),
                                  extension=Descriptor.extension(WIDE, 7)) == {
        Reason.UNKNOWN_HANDLE}
    assert run_wide(model, wide_rule(8, 1, 1, 8, 0), slot=WIDE_BASE, index=14) == []
    flush = Descriptor.flush(WIDE)
    assert model.step(flush, completion(flush, index=16), 16) == []
    assert model.region_used(WIDE) == 0 and model.rule_by_handle(8) is None


def test_extension_rules():
    model = make_wide_model(key_width=200)
    insert, extension = wide_rule(20, 0x55, 0xFF, 0x20, 3)

    # The next entry is no EXTENSION: MISSING_EXTENSION, then it runs alone
    narrow = Descriptor.insert(ACL, 21, 0x5, 0xF, 0x21, priority=1)
    assert model.step(insert, completion(insert, Reason.MISSING_EXTENSION), 0) == []
    assert model.step(narrow, completion(narrow, slot=64, index=1), 1) == []
    assert model.rule_by_handle(21).slot == 64 and model.rule_by_handle(20) is None

    # A wrong reason on the held command is reported at the next entry
    model.step(insert, completion(insert, Reason.OK, 2, slot=WIDE_BASE), 2)
    errors = model.step(Descriptor.fence(), completion(Descriptor.fence(), index=3), 3)
    assert any("MISSING_EXTENSION" in e for e in errors)

    # A wide command followed by another wide command: the first is missing its EXTENSION
    second, second_ext = wide_rule(22, 0x66, 0xFF, 0x22, 3)
    assert model.step(insert, completion(insert, Reason.MISSING_EXTENSION, 4), 4) == []
    assert model.step(second, completion(second, slot=WIDE_BASE, index=5), 5) == []
    assert model.step(second_ext, completion(second_ext, slot=WIDE_BASE, index=6), 6) == []
    assert model.rule_by_handle(22).slot == WIDE_BASE

    # An EXTENSION with no wide command before it
    lone = Descriptor.extension(WIDE, 30, 1, 1)
    assert model.expected_reasons(lone) == {Reason.ORPHAN_EXTENSION}
    assert model.step(lone, completion(lone, Reason.ORPHAN_EXTENSION, 7), 7) == []
    assert model.step(narrow, completion(narrow, Reason.DUPLICATE_HANDLE, 8), 8) == []
    assert model.step(lone, completion(lone, Reason.ORPHAN_EXTENSION, 9), 9) == []

    # Table or handle differ: both EXTENSION_MISMATCH, the EXTENSION with its command's handle
    for other in (Descriptor.extension(WIDE, 31, 0x55, 0xFF), Descriptor.extension(ACL, 20, 0x55, 0xFF)):
        assert model.step(insert, completion(insert, Reason.EXTENSION_MISMATCH, 10), 10) == []
        assert model.step(other, completion(other, Reason.EXTENSION_MISMATCH, 11, handle=20), 11) == []
    assert model.rule_by_handle(20) is None

    # Fetch error on the command: its EXTENSION is taken as FETCH_ERROR too
    assert model.step(insert, completion(insert, Reason.FETCH_ERROR, 12), 12, fetch_error=True) == []
    assert model.step(extension, completion(extension, Reason.FETCH_ERROR, 13), 13) == []
    assert model.step(extension, completion(extension, Reason.ORPHAN_EXTENSION, 14), 14) == []

    # Fetch error on the EXTENSION: both FETCH_ERROR
    assert model.step(insert, completion(insert, Reason.FETCH_ERROR, 15), 15) == []
    assert model.step(extension, completion(extension, Reason.FETCH_ERROR, 16), 16,
                      fetch_error=True) == []
    assert model.rule_by_handle(20) is None

    # The pair is checked as one rule in the release 1.0 order
    def pair_reasons(command, ext):
        return model.expected_reasons(command, extension=ext)

    assert pair_reasons(insert, extension) == {Reason.OK}
    assert pair_reasons(insert, extension.copy().set_bit(0, 32)) == {Reason.RESERVED_BITS}
    assert pair_reasons(insert, extension.copy().set_bit(1, 0)) == {Reason.RESERVED_BITS}
    assert pair_reasons(insert, extension.copy().set_bit(7, 40)) == {Reason.RESERVED_BITS}
    assert pair_reasons(insert.copy().set_bit(0, 45), extension) == {Reason.RESERVED_BITS}
    read, read_ext = Descriptor.wide_read(WIDE, 22)
    assert pair_reasons(read, read_ext) == {Reason.OK}
    assert pair_reasons(read, Descriptor.extension(WIDE, 22, key=1)) == {Reason.RESERVED_BITS}
    big_handle = Descriptor.wide_insert(WIDE, 5000, 0, 0, 1, 1)
    assert pair_reasons(*big_handle) == {Reason.HANDLE_RANGE}
    too_long = wide_rule(23, 1 << 200, 1 << 200, 1, 1)
    assert pair_reasons(*too_long) == {Reason.PREFIX_TOO_LONG}
    just_fits = wide_rule(23, 1 << 199, 1 << 199, 1, 1)
    assert pair_reasons(*just_fits) == {Reason.OK}
    tail_outside = Descriptor.wide_insert(WIDE, 23, 0x3, 0x1, 1, 1)
    assert pair_reasons(*tail_outside) == {Reason.KEY_OUTSIDE_MASK}
    head_outside = Descriptor.wide_insert(WIDE, 23, 0x3 << 140, 0x1 << 140, 1, 1)
    assert pair_reasons(*head_outside) == {Reason.KEY_OUTSIDE_MASK}
    assert pair_reasons(*wide_rule(22, 0, 0, 1, 1)) == {Reason.DUPLICATE_HANDLE}
    assert pair_reasons(*wide_rule(21, 0, 0, 1, 1)) == {Reason.DUPLICATE_HANDLE}
    model.set_region_flags(WIDE, degraded=True)
    assert pair_reasons(insert, extension) == {Reason.REGION_DEGRADED}
    assert pair_reasons(read, read_ext) == {Reason.OK}

    # Rejected pairs change nothing and carry no slot
    model.set_region_flags(WIDE, degraded=False)
    versions = len(model.versions)
    assert run_wide(model, too_long, Reason.PREFIX_TOO_LONG, index=17) == []
    assert len(model.versions) == versions
    assert run_wide(model, too_long, Reason.PREFIX_TOO_LONG, slot=WIDE_BASE, index=19)

    # A disabled region whose REGION_CFG has ACL and WIDE set still pairs
    model.csr_write(region_csr(4, RegionCsr.CFG), region_cfg_word(False, True, 280, True), RESP_OKAY)
    off_insert, off_ext = Descriptor.wide_insert(4, 40, 0, 0, 1)
    assert model.is_wide_command(off_insert)
    assert run_wide(model, (off_insert, off_ext), Reason.TABLE_INVALID, index=21) == []
    assert not model.is_wide_command(Descriptor.insert(ACL, 1, 0, 0, 1))
    assert not model.is_wide_command(Descriptor.delete(WIDE, 22))


def test_wide_region_full_and_pair_moves():
    model = make_wide_model(size=12)
    # Priorities 0, 1, 2 in pairs at 128, 130, 132; a free pair at 134; 3, 4 at 136, 138
    for n, (priority, slot) in enumerate(((0, 128), (1, 130), (2, 132), (3, 136), (4, 138))):
        assert run_wide(model, wide_rule(50 + n, 0, 0, 0x50 + n, priority), slot=slot,
                        index=2 * n) == []
    late = wide_rule(60, 0, 0, 0x60, 0)
    free, plans, chain = model.insert_plans(WIDE, model_join(late))
    assert free == [] and chain == 4
    assert plans == [Plan(130, ((132, 134), (130, 132)), "up")]
    assert run_wide(model, late, slot=130, moves=2, index=20) == []
    assert {r.handle: r.slot for r in model.rules[WIDE].values()} == {
        50: 128, 51: 132, 52: 134, 53: 136, 54: 138, 60: 130}
    assert model.ordering_errors(WIDE) == []
    # The last free pair is taken: REGION_FULL
    assert model.region_used(WIDE) == 12 and model.free_units(WIDE) == []
    assert model.expected_reasons(*wide_rule(62, 0, 0, 1, 9)[:1],
                                  extension=wide_rule(62, 0, 0, 1, 9)[1]) == {Reason.REGION_FULL}

    # A stranded pair stays used: with one slot short of a pair the region is full too
    spare = make_wide_model(size=6)
    assert run_wide(spare, wide_rule(70, 0, 0, 1, 1), slot=WIDE_BASE + 2) == []
    spare.strand_copy(WIDE, WIDE_BASE + 4)
    assert spare.region_used(WIDE) == 4
    assert spare.free_units(WIDE) == [WIDE_BASE]
    spare.stuck[WIDE].discard(WIDE_BASE + 5)
    spare.strand_copy(WIDE, WIDE_BASE + 1)
    assert spare.stuck[WIDE] == {WIDE_BASE + 1, WIDE_BASE + 4}
    assert spare.free_units(WIDE) == []
    assert spare.expected_reasons(*wide_rule(71, 0, 0, 1, 1)[:1],
                                  extension=wide_rule(71, 0, 0, 1, 1)[1]) == {Reason.REGION_FULL}


def model_join(entries):
    from atc_model import WideCommand
    return WideCommand.join(*entries)


# Lookup beats, pairing and FRAMING

def beat(cycle, more, table, key=0, tag=0, parity_ok=True):
    return (cycle, more, table, key, parity_ok, tag)


def static_cfg(model):
    return lambda cycle, table: model.regions[table]


def kinds(requests):
    return [(r.kind, r.table, r.tag, r.issue_cycle, r.beat_cycles) for r in requests]


def test_pair_beats_good_pairs_and_narrow():
    from atc_pairing import pair_beats

    model = make_wide_model()
    head, tail = 0xABC, 0x123
    requests = pair_beats([
        beat(10, True, WIDE, head, tag=7),
        beat(11, False, WIDE, tail, tag=7),
        beat(12, False, ROUTE, 0x0A000001, tag=8),
        beat(20, True, WIDE, head, tag=9),
        beat(25, False, WIDE, tail, tag=9, parity_ok=False),
        beat(26, False, 6, 0x1, tag=10),
    ], static_cfg(model))
    assert kinds(requests) == [
        ("wide", WIDE, 7, 11, (10, 11)),
        ("narrow", ROUTE, 8, 12, (12,)),
        ("wide", WIDE, 9, 25, (20, 25)),
        ("narrow", 6, 10, 26, (26,)),
    ]
    assert requests[0].key == (head << 140) | tail and requests[0].parity_ok
    assert not requests[2].parity_ok and requests[2].head_parity_ok and not requests[2].tail_parity_ok
    assert requests[0].result_cycle(7) == 22


def test_pair_beats_framing_cases():
    from atc_pairing import (CAUSE_LONE_SECOND, CAUSE_NOT_WIDE, CAUSE_SECOND_FIRST, CAUSE_TABLE,
                             CAUSE_TAG, pair_beats)

    model = make_wide_model()
    cfg = static_cfg(model)

    # Lost first beat: a lone second beat on a wide table
    lost_first = pair_beats([beat(5, False, WIDE, 1, tag=3)], cfg)
    assert kinds(lost_first) == [("framing", WIDE, 3, 5, (5,))]
    assert lost_first[0].cause == CAUSE_LONE_SECOND and lost_first[0].key is None

    # Lost second beat: hiA, hiB, loB ends A alone in B's result cycle and pairs B
    lost_second = pair_beats([beat(5, True, WIDE, 1, tag=1), beat(9, True, WIDE, 2, tag=2),
                              beat(10, False, WIDE, 3, tag=2)], cfg)
    assert kinds(lost_second) == [("framing", WIDE, 1, 9, (5,)), ("wide", WIDE, 2, 10, (9, 10))]
    assert lost_second[0].cause == CAUSE_SECOND_FIRST
    assert lost_second[1].key == (2 << 140) | 3

    # Two first beats in a row, the second then left held with no request
    twice = pair_beats([beat(5, True, WIDE, 1, tag=1), beat(6, True, WIDE, 2, tag=2)], cfg)
    assert kinds(twice) == [("framing", WIDE, 1, 6, (5,))]

    # The held beat's table is named, whatever the new first beat's
    other = pair_beats([beat(5, True, ACL, 1, tag=1), beat(6, True, WIDE, 2, tag=2)], cfg)
    assert kinds(other) == [("framing", ACL, 1, 6, (5,))]

    # Table and tag mismatch: one FRAMING result with the second beat's table and tag
    table = pair_beats([beat(5, True, WIDE, 1, tag=1), beat(6, False, ACL, 2, tag=1)], cfg)
    assert kinds(table) == [("framing", ACL, 1, 6, (5, 6))] and table[0].cause == CAUSE_TABLE
    tag = pair_beats([beat(5, True, WIDE, 1, tag=1), beat(6, False, WIDE, 2, tag=4)], cfg)
    assert kinds(tag) == [("framing", WIDE, 4, 6, (5, 6))] and tag[0].cause == CAUSE_TAG

    # A narrow table, or one not enabled, sent as a pair
    for name in (ACL, 6):
        narrow = pair_beats([beat(5, True, name, 1, tag=1), beat(6, False, name, 2, tag=1)], cfg)
        assert kinds(narrow) == [("framing", name, 1, 6, (5, 6))]
        assert narrow[0].cause == CAUSE_NOT_WIDE

    # Reset between the beats drops the held beat, and the next access starts afresh
    reset = pair_beats([beat(5, True, WIDE, 1, tag=1), ("reset", 7), beat(30, False, WIDE, 2, tag=1),
                        beat(31, True, WIDE, 1, tag=2), beat(32, False, WIDE, 2, tag=2)], cfg)
    assert kinds(reset) == [("framing", WIDE, 1, 30, (30,)), ("wide", WIDE, 2, 32, (31, 32))]

    # The configuration is taken at the second beat
    def changing(cycle, name):
        return model.regions[name] if cycle < 100 else model.regions[ACL]
    late = pair_beats([beat(99, True, WIDE, 1, tag=1), beat(100, False, WIDE, 2, tag=1)], changing)
    assert kinds(late) == [("framing", WIDE, 1, 100, (99, 100))]


def test_framing_and_wide_answers():
    from atc_pairing import pair_beats

    model = make_wide_model()
    model.csr_write(Csr.GLOBAL_FAIL_ACTION, 0xEE, RESP_OKAY)
    key = (0x1 << 140) | 0x2
    assert run_wide(model, wide_rule(1, key, WIDE_FULL, 0xAA, 1), slot=WIDE_BASE) == []
    cfg = static_cfg(model)
    framing, on_acl, disabled = (
        pair_beats([beat(5, False, WIDE, 2, tag=1)], cfg)[0],
        pair_beats([beat(5, True, ACL, 1), beat(6, False, ACL, 2)], cfg)[0],
        pair_beats([beat(5, True, 6, 1), beat(6, False, 6, 2)], cfg)[0],
    )
    assert model.expect_request(framing) == {(0, 0xF2, Status.FRAMING, 0)}
    assert model.expect_request(on_acl) == {(0, 0xF1, Status.FRAMING, 0)}
    assert model.expect_request(disabled) == {(0, 0xEE, Status.FRAMING, 0)}
    # A FRAMING result is the same whatever the parity or device state
    assert model.expect_lookup(WIDE, None, parity_ok=False, device_error=True, framing=True) == {
        (0, 0xF2, Status.FRAMING, 0)}

    good = pair_beats([beat(5, True, WIDE, 1), beat(6, False, WIDE, 2)], cfg)[0]
    assert model.expect_request(good) == {(1, 0xAA, Status.OK, WIDE_BASE)}
    bad_head = pair_beats([beat(5, True, WIDE, 1, parity_ok=False), beat(6, False, WIDE, 2)], cfg)[0]
    assert model.expect_request(bad_head) == {(0, 0xF2, Status.KEY_PARITY, 0)}
    assert model.expect_request(bad_head, device_error=True) == {(0, 0xF2, Status.KEY_PARITY, 0)}
    assert model.expect_request(good, device_error=True) == {(0, 0xF2, Status.DEVICE_ERROR, 0)}
    assert model.expect_request(good, ecc=True) == {(0, 0xF2, Status.ECC, 0)}
    model.set_region_flags(WIDE, fail_closed=True)
    assert model.expect_request(good) == {(0, 0xF2, Status.FAIL_CLOSED, 0)}
    # Fail-closed comes before a device error, as for a narrow search
    assert model.expect_request(good, device_error=True) == {(0, 0xF2, Status.FAIL_CLOSED, 0)}
    assert model.expect_request(bad_head, device_error=True) == {(0, 0xF2, Status.KEY_PARITY, 0)}
    model.set_region_flags(WIDE, fail_closed=False, flush_active=True)
    assert model.expect_request(good) == {(0, 0xD2, Status.OK, 0)}


def test_ordering_counts_wide_search_at_second_beat():
    from atc_pairing import pair_beats

    model = make_wide_model()
    key = (0x1 << 140) | 0x2
    model.set_key_pool([(WIDE, key)])
    # The rule takes effect in cycles [100, 110]
    assert run_wide(model, wide_rule(1, key, WIDE_FULL, 0xAA, 1), slot=WIDE_BASE, start=100,
                    end=110) == []
    cfg = static_cfg(model)
    hit = (1, 0xAA, Status.OK, WIDE_BASE)
    miss = (0, 0xD2, Status.OK, 0)

    # First beat before the window, second after it: only the new table
    split = pair_beats([beat(90, True, WIDE, 1), beat(120, False, WIDE, 2)], cfg)[0]
    checker = OrderingChecker(model)
    checker.add_request(split, *hit)
    assert checker.check() == []
    checker = OrderingChecker(model)
    checker.add_request(split, *miss)
    assert len(checker.check()) == 1

    # Both beats before the window: only the old table
    early = pair_beats([beat(80, True, WIDE, 1), beat(95, False, WIDE, 2)], cfg)[0]
    checker = OrderingChecker(model)
    checker.add_request(early, *hit)
    assert len(checker.check()) == 1

    # A FRAMING result matches its own answer in every version
    framing = pair_beats([beat(105, False, WIDE, 2, tag=3)], cfg)[0]
    checker = OrderingChecker(model)
    checker.add_request(framing, 0, 0xF2, Status.FRAMING, 0)
    assert checker.check() == []
    checker.add_request(framing, 0, 0xD2, Status.OK, 0)
    assert len(checker.check()) == 1


def test_config_at_windows():
    model = make_model()
    model.csr_write(region_csr(4, RegionCsr.BASE), 200, RESP_OKAY, start=0, end=1)
    model.csr_write(region_csr(4, RegionCsr.SIZE), 16, RESP_OKAY, start=2, end=3)
    model.csr_write(region_csr(4, RegionCsr.CFG), region_cfg_word(True, True, 280, True),
                    RESP_OKAY, start=50, end=60)
    assert not model.config_at(40, 4).enable
    assert model.config_at(61, 4).wide
    try:
        model.config_at(55, 4)
    except Exception as error:
        assert "changes type" in str(error)
    else:
        raise AssertionError("a cycle inside the enable window must be refused")


def test_failed_wide_insert_keeps_finished_pair_moves():
    model = make_wide_model(size=12)
    for n, (priority, slot) in enumerate(((0, 128), (1, 130), (2, 132), (3, 136), (4, 138))):
        assert run_wide(model, wide_rule(50 + n, n + 1, 0xFF, 0x50 + n, priority), slot=slot,
                        index=2 * n) == []
    late = wide_rule(60, 0, 0, 0x60, 0)
    command, extension = late
    assert model.expected_reasons(command, device_fault=True, extension=extension) == {
        Reason.OK, Reason.DEVICE_ERROR}

    # The first pair move (132 to 134) finished, the second failed
    failed = completion(command, Reason.DEVICE_ERROR, 20, moves=1)
    assert model.step(command, failed, 20, device_fault=True) == []
    ext_failed = completion(extension, Reason.DEVICE_ERROR, 21, handle=60, moves=1)
    assert model.step(extension, ext_failed, 21, device_fault=True) == []
    assert {r.handle: r.slot for r in model.rules[WIDE].values()} == {
        50: 128, 51: 130, 52: 134, 53: 136, 54: 138}
    assert model.rule_by_handle(60) is None
    assert model.failed_move == (130, 132)
    # The rule of the failed move may be hit at its source or its target copy
    assert {o.slot for o in model.answer(len(model.versions) - 2, WIDE, 2)} >= {130}

    # A failed command's EXTENSION must repeat its moves
    other = make_wide_model(size=12)
    for n, (priority, slot) in enumerate(((0, 128), (1, 130), (2, 132), (3, 136), (4, 138))):
        run_wide(other, wide_rule(50 + n, n + 1, 0xFF, 0x50 + n, priority), slot=slot, index=2 * n)
    other.step(command, completion(command, Reason.DEVICE_ERROR, 20, moves=1), 20,
               device_fault=True)
    errors = other.step(extension, completion(extension, Reason.DEVICE_ERROR, 21, moves=0), 21,
                        device_fault=True)
    assert any("EXTENSION slot" in e for e in errors)


def test_fetch_error_rules_across_entries():
    model = make_wide_model()
    insert, extension = wide_rule(20, 0x55, 0xFF, 0x20, 3)
    fence = Descriptor.fence()

    # A failed fetch, then an EXTENSION: FETCH_ERROR; a second EXTENSION after that is an orphan
    assert model.step(fence, completion(fence, Reason.FETCH_ERROR, 0), 0, fetch_error=True) == []
    assert model.step(extension, completion(extension, Reason.FETCH_ERROR, 1), 1) == []
    assert model.step(extension, completion(extension, Reason.ORPHAN_EXTENSION, 2), 2) == []
    errors = model.step(extension, completion(extension, Reason.FETCH_ERROR, 3), 3)
    assert any("ORPHAN_EXTENSION" in e for e in errors)

    # A failed fetch, then a narrow command: it runs on its own
    narrow = Descriptor.insert(ACL, 21, 0x5, 0xF, 0x21, priority=1)
    assert model.step(fence, completion(fence, Reason.FETCH_ERROR, 4), 4, fetch_error=True) == []
    assert model.step(narrow, completion(narrow, index=5, slot=64), 5) == []

    # The wide command's reason must repeat on its EXTENSION
    model.step(insert, completion(insert, index=6, slot=WIDE_BASE), 6)
    errors = model.step(extension, completion(extension, Reason.REGION_FULL, 7, slot=WIDE_BASE), 7)
    assert any("EXTENSION reason" in e for e in errors)


def test_region_type_changed_after_the_syntax_check():
    model = make_wide_model()
    # Taken as wide, while the region is a narrow ACL region at execution
    model.csr_write(region_csr(3, RegionCsr.BASE), 300, RESP_OKAY)
    model.csr_write(region_csr(3, RegionCsr.SIZE), 16, RESP_OKAY)
    model.csr_write(region_csr(3, RegionCsr.CFG), region_cfg_word(True, True, 140), RESP_OKAY)
    insert, extension = Descriptor.wide_insert(3, 40, 0, 0, 1, 1)
    assert model.step(insert, completion(insert, Reason.TABLE_INVALID, 0), 0, taken_wide=True) == []
    assert model.step(extension, completion(extension, Reason.TABLE_INVALID, 1, handle=40), 1) == []

    # Taken as one entry, while the region is ACL_WIDE at execution
    narrow = Descriptor.insert(WIDE, 41, 0, 0, 1, 1)
    assert model.expected_reasons(narrow) == {Reason.TABLE_INVALID}
    assert model.step(narrow, completion(narrow, Reason.TABLE_INVALID, 2), 2, taken_wide=False) == []
    read = Descriptor.read(WIDE, 41)
    assert model.step(read, completion(read, Reason.TABLE_INVALID, 3), 3, taken_wide=False) == []

    # A DELETE of a wide region is one entry whatever taken_wide says
    delete = Descriptor.delete(WIDE, 41)
    assert model.step(delete, completion(delete, Reason.UNKNOWN_HANDLE, 4), 4, taken_wide=True) == []


def test_failed_wide_delete_after_the_head_invalidate():
    model = make_wide_model()
    key = (0x3 << 140) | 0x4
    assert run_wide(model, wide_rule(9, key, WIDE_FULL, 0x99, 2), slot=WIDE_BASE + 2) == []
    delete = Descriptor.delete(WIDE, 9)
    assert model.step(delete, completion(delete, Reason.DEVICE_ERROR, 2, slot=WIDE_BASE + 2), 2,
                      device_fault=True) == []
    model.wide_delete_failed(9, head_invalidated=True, start=100, end=200)

    # The pair no longer matches, and both of its slots stay used
    assert model.expect_lookup(WIDE, key) == {(0, 0xD2, Status.OK, 0)}
    model.set_region_flags(WIDE, start=100, end=200, degraded=True, fail_closed=True)
    assert model.region_used(WIDE) == 2
    assert model.free_units(WIDE) == [WIDE_BASE + n for n in range(0, WIDE_SIZE, 2) if n != 2]
    assert model.expect_lookup(WIDE, key) == {(0, 0xF2, Status.FAIL_CLOSED, 0)}

    # READ returns the rule at its head slot, and never UNKNOWN_HANDLE
    read, read_ext = Descriptor.wide_read(WIDE, 9)
    assert model.expected_reasons(read, extension=read_ext) == {Reason.OK}
    assert run_wide(model, (read, read_ext), slot=WIDE_BASE + 2, index=3,
                    read=(2, 0x99, key, WIDE_FULL)) == []
    assert run_wide(model, (read, read_ext), Reason.UNKNOWN_HANDLE, index=5)
    assert run_wide(model, (read, read_ext), slot=WIDE_BASE + 4, index=7,
                    read=(2, 0x99, key, WIDE_FULL))

    # The handle stays taken in every region, and its own region refuses the rest
    assert model.expected_reasons(Descriptor.insert(ACL, 9, 0, 0, 1)) == {Reason.DUPLICATE_HANDLE}
    assert model.expected_reasons(Descriptor.delete(ACL, 9)) == {Reason.HANDLE_REGION}
    assert model.expected_reasons(delete) == {Reason.REGION_DEGRADED}

    # A flush forgets it
    flush = Descriptor.flush(WIDE)
    assert model.step(flush, completion(flush, index=9), 9) == []
    assert model.expected_reasons(read, extension=read_ext) == {Reason.UNKNOWN_HANDLE}
    assert model.expected_reasons(Descriptor.insert(ACL, 9, 0, 0, 1)) == {Reason.OK}
    assert model.region_used(WIDE) == 0


def test_failed_wide_delete_at_the_head():
    model = make_wide_model()
    key = (0x6 << 140) | 0x7
    assert run_wide(model, wide_rule(10, key, WIDE_FULL, 0xAB, 1), slot=WIDE_BASE + 4) == []
    delete = Descriptor.delete(WIDE, 10)
    assert model.step(delete, completion(delete, Reason.DEVICE_ERROR, 2), 2, device_fault=True) == []
    model.wide_delete_failed(10, head_invalidated=False)
    assert model.expect_lookup(WIDE, key) == {(1, 0xAB, Status.OK, WIDE_BASE + 4)}
    assert model.region_used(WIDE) == 2
    model.set_region_flags(WIDE, degraded=True, fail_closed=True)
    assert run_wide(model, Descriptor.wide_read(WIDE, 10), slot=WIDE_BASE + 4, index=3,
                    read=(1, 0xAB, key, WIDE_FULL)) == []


def pair_move_table(size=12):
    """Priorities 0, 1, 2 at 128, 130, 132, a free pair at 134, and 3, 4 at
    136, 138: a priority 0 insert moves 132 to 134, then 130 to 132."""
    model = make_wide_model(size=size)
    for n, (priority, slot) in enumerate(((0, 128), (1, 130), (2, 132), (3, 136), (4, 138))):
        assert run_wide(model, wide_rule(50 + n, n + 1, 0xFF, 0x50 + n, priority), slot=slot,
                        index=2 * n) == []
    return model


def test_stuck_source_tail_of_a_pair_move():
    model = pair_move_table()
    late = wide_rule(60, 0, 0, 0x60, 0)
    command, extension = late

    # The second move's source head is invalidated, its tail fails four
    # times: both moves are done and counted, and the tail slot stays used
    model.expect_stuck_source_tail(WIDE, 130)
    errors = run_wide(model, late, Reason.DEVICE_ERROR, index=20, moves=2, device_fault=True,
                      moves_seen=[(132, 134), (130, 132)])
    assert errors == []
    assert {r.handle: r.slot for r in model.rules[WIDE].values()} == {
        50: 128, 51: 132, 52: 134, 53: 136, 54: 138}
    assert model.rule_by_handle(60) is None
    assert model.failed_move is None and model.last_moves == ((132, 134), (130, 132))
    assert model.moves_done == 2
    assert model.stuck[WIDE] == {131}
    assert model.region_used(WIDE) == 11
    assert model.expect_lookup(WIDE, 2) == {(1, 0x51, Status.OK, 132)}
    # The pair with a stuck tail is not free, so no pair is left
    assert model.free_units(WIDE) == []
    assert model.expected_reasons(*wide_rule(61, 0, 0, 1, 9)[:1],
                                  extension=wide_rule(61, 0, 0, 1, 9)[1]) == {Reason.REGION_FULL}

    # The move must be counted
    uncounted = pair_move_table()
    uncounted.expect_stuck_source_tail(WIDE, 130)
    errors = run_wide(uncounted, late, Reason.DEVICE_ERROR, index=20, moves=1, device_fault=True)
    assert any("must be the last move counted" in e for e in errors)

    # And the command must fail
    done = pair_move_table()
    done.expect_stuck_source_tail(WIDE, 130)
    errors = run_wide(done, late, slot=130, index=20, moves=2, device_fault=True)
    assert any("expected DEVICE_ERROR" in e for e in errors)
    assert done.stuck_tail is None
    try:
        done.expect_stuck_source_tail(WIDE, 131)
    except Exception as error:
        assert "head slot" in str(error)
    else:
        raise AssertionError("a tail slot must be refused")


def narrow_acl_model(size):
    model = AtcModel()
    for reg, value in (
        (RegionCsr.BASE, 64),
        (RegionCsr.SIZE, size),
        (RegionCsr.DEFAULT_ACTION, 0xD1),
        (RegionCsr.FAIL_ACTION, 0xF1),
        (RegionCsr.CFG, region_cfg_word(True, True, 104)),
    ):
        assert model.csr_write(region_csr(ACL, reg), value, RESP_OKAY) == []
    return model


def test_stuck_narrow_insert_target():
    model = narrow_acl_model(size=2)
    assert run(model, Descriptor.insert(ACL, 1, 0x12, 0xFF, 0xA1, priority=1), slot=64) == []

    # The failed INSERT adds no rule, and its target stays used
    late = Descriptor.insert(ACL, 2, 0x34, 0xFF, 0xA2, priority=2)
    failed = Completion(index=1, opcode=late.opcode, reason=Reason.DEVICE_ERROR, handle=2)
    assert model.step(late, failed, 1, start=100, end=200, device_fault=True) == []
    model.strand_copy(ACL, 65)
    model.set_region_flags(ACL, start=100, end=200, degraded=True, fail_closed=True)
    assert model.rule_by_handle(2) is None and model.stuck[ACL] == {65}
    assert model.region_used(ACL) == 2
    assert model.used_slots(ACL) == {64, 65}

    # Degraded: READ only, searches fail closed, the disable refused
    assert model.expected_reasons(Descriptor.read(ACL, 2)) == {Reason.UNKNOWN_HANDLE}
    assert model.expected_reasons(Descriptor.read(ACL, 1)) == {Reason.OK}
    assert model.expected_reasons(late) == {Reason.REGION_DEGRADED}
    assert model.expected_reasons(Descriptor.delete(ACL, 1)) == {Reason.REGION_DEGRADED}
    assert model.expect_lookup(ACL, 0x12) == {(0, 0xF1, Status.FAIL_CLOSED, 0)}
    cfg = region_csr(ACL, RegionCsr.CFG)
    assert model.csr_write_responses(cfg, region_cfg_word(False, True, 104)) == {RESP_SLVERR}

    # A flush frees the target and recovers the region
    flush = Descriptor.flush(ACL)
    assert run(model, flush, index=2, start=300, end=400) == []
    assert model.region_used(ACL) == 0 and model.stuck[ACL] == set()
    assert model.csr_write_responses(cfg, region_cfg_word(False, True, 104)) == {RESP_OKAY}
    assert model.expected_reasons(late) == {Reason.OK}
    assert run(model, late, slot=65, index=3) == []

    # A region of one slot, held by the stuck target alone, cannot be disabled
    lone = narrow_acl_model(size=1)
    rule = Descriptor.insert(ACL, 3, 0x56, 0xFF, 0xA3)
    failed = Completion(index=0, opcode=rule.opcode, reason=Reason.DEVICE_ERROR, handle=3)
    assert lone.step(rule, failed, 0, device_fault=True) == []
    lone.strand_copy(ACL, 64)
    assert lone.rules[ACL] == {} and lone.region_used(ACL) == 1
    assert lone.csr_write_responses(cfg, region_cfg_word(False, True, 104)) == {RESP_SLVERR}

    # Before the region is marked degraded, the stuck slot alone fills it
    assert lone.expected_reasons(rule) == {Reason.REGION_FULL}
    lone.set_region_flags(ACL, degraded=True, fail_closed=True)
    assert lone.expected_reasons(rule) == {Reason.REGION_DEGRADED}
    assert run(lone, flush, index=1) == []
    assert lone.region_used(ACL) == 0
    assert lone.csr_write_responses(cfg, region_cfg_word(False, True, 104)) == {RESP_OKAY}


# Table map and SWAP

SPARE = 2


def make_swap_model():
    """Route regions 0 and 2 (live and spare) and ACL regions 1 and 3."""
    model = make_model()
    setup = [
        (SPARE, 96, 64, 32, False, 0xD2, 0xF2),
        (3, 160, 16, 104, True, 0xD3, 0xF3),
    ]
    configure_regions(model, setup)
    return model


def swap_run(model, desc, reason=Reason.OK, index=0, start=None, end=None, **fields):
    cpl = Completion(index=index, opcode=Opcode.SWAP, reason=reason)
    for name, value in fields.items():
        setattr(cpl, name, value)
    return model.step(desc, cpl, index, start=start, end=end)


def exchanged(model, *pairs):
    return swap_entries(model.table_map, pairs)


def test_table_map_words_and_swap_descriptor():
    model = AtcModel()
    assert model.table_map == TABLE_MAP_IDENTITY
    assert model.table_map_word() == TABLE_MAP_IDENTITY_WORD == 0x00FAC688
    assert unpack_table_map(TABLE_MAP_IDENTITY_WORD) == TABLE_MAP_IDENTITY
    new_map = (2, 1, 0, 3, 4, 5, 6, 7)
    desc = Descriptor.swap(new_map, {0, 2}, TABLE_MAP_IDENTITY)
    assert desc.opcode == Opcode.SWAP
    assert desc.swap_new_map == new_map
    assert desc.swap_commit == 0x05
    assert desc.swap_expected_map == TABLE_MAP_IDENTITY
    assert desc.words[1] == pack_table_map(new_map) | 0x05 << 24 | TABLE_MAP_IDENTITY_WORD << 32
    assert not desc.swap_reserved_set()
    assert Descriptor.swap(new_map, 0x05, TABLE_MAP_IDENTITY_WORD).words == desc.words
    assert Descriptor.swap(new_map, 0, TABLE_MAP_IDENTITY, reserved=0x80).swap_reserved_set()
    assert not all(AtcModel().batch_error)


def test_swap_check_order():
    model = make_swap_model()
    good = Descriptor.swap(exchanged(model, (0, 2)), {0}, model.table_map)
    assert model.expected_reasons(good) == {Reason.OK}
    assert model.expected_reasons(good, fetch_error=True) == {Reason.FETCH_ERROR}

    # Every reserved field, each alone
    reserved = [(0, 8), (0, 15), (0, 16), (0, 31), (0, 32), (0, 39), (0, 40), (0, 63),
                (1, 56), (1, 63)]
    reserved += [(word, bit) for word in range(2, 8) for bit in (0, 11, 12, 63)]
    for word, bit in reserved:
        assert model.expected_reasons(good.copy().set_bit(word, bit)) == {Reason.RESERVED_BITS}, \
            (word, bit)

    # Reserved bits first, then the new map, then the expected map, then the batch
    not_permutation = (0, 0, 2, 3, 4, 5, 6, 7)
    bad_map = Descriptor.swap(not_permutation, {0}, (1,) * 8)
    assert model.expected_reasons(bad_map) == {Reason.BAD_TABLE_MAP}
    assert model.expected_reasons(bad_map.copy().set_bit(0, 9)) == {Reason.RESERVED_BITS}
    stale = Descriptor.swap(exchanged(model, (0, 2)), {0, 1}, (1, 0, 2, 3, 4, 5, 6, 7))
    assert model.expected_reasons(stale) == {Reason.STALE_TABLE_MAP}
    assert model.expected_reasons(Descriptor.swap(model.table_map, 0, (0,) * 8)) == \
        {Reason.STALE_TABLE_MAP}
    # Table 1 (ACL) to a disabled region fails the batch, but staleness is checked first
    failing = swap_entries(model.table_map, [(1, 5)])
    assert model.expected_reasons(Descriptor.swap(failing, {1}, model.table_map)) == \
        {Reason.BATCH_FAILED}
    assert model.expected_reasons(Descriptor.swap(failing, {1}, stale.swap_expected_map)) == \
        {Reason.STALE_TABLE_MAP}


def test_swap_batch_failed_causes():
    model = make_swap_model()
    current = model.table_map

    def reason(new_map, commit):
        return model.swap_reasons(Descriptor.swap(new_map, commit, current))

    # Disabled new region; outside the commit set it is not checked
    assert reason(swap_entries(current, [(0, 5)]), {0}) == {Reason.BATCH_FAILED}
    assert reason(swap_entries(current, [(0, 5)]), {5}) == {Reason.OK}
    assert reason(swap_entries(current, [(0, 5)]), set()) == {Reason.OK}
    # Type: route replaced by ACL, while an ACL for a disabled region is allowed
    assert reason(swap_entries(current, [(0, 1)]), {0}) == {Reason.BATCH_FAILED}
    assert reason(swap_entries(current, [(5, 1)]), {5}) == {Reason.OK}
    assert model.batch_causes(swap_entries(current, [(0, 1)]), 0x01) == [
        "table 0 to region 1: acl replaces route region 0"]
    # A route region for a route region passes
    assert reason(swap_entries(current, [(0, SPARE)]), {0, SPARE}) == {Reason.OK}
    # Degraded, and the check applies when the region does not change
    model.set_region_flags(SPARE, degraded=True)
    assert model.batch_error[SPARE]
    assert reason(swap_entries(current, [(0, SPARE)]), {0}) == {Reason.BATCH_FAILED}
    assert reason(current, {SPARE}) == {Reason.BATCH_FAILED}
    assert reason(current, {0}) == {Reason.OK}
    # A flag alone, after the degrade is gone, still fails the batch
    model.set_region_flags(SPARE, degraded=False)
    assert model.batch_error[SPARE]
    assert reason(swap_entries(current, [(0, SPARE)]), {0}) == {Reason.BATCH_FAILED}
    assert run(model, Descriptor.flush(SPARE)) == []
    assert not model.batch_error[SPARE]
    assert reason(swap_entries(current, [(0, SPARE)]), {0}) == {Reason.OK}


def test_batch_flag_events():
    model = make_swap_model()
    assert run(model, route(1, 0x0A, 8, 0x100, table=SPARE), slot=100) == []
    assert not any(model.batch_error)

    # READ, FENCE and SWAP refusals name no batch
    assert run(model, Descriptor.read(SPARE, 77), reason=Reason.UNKNOWN_HANDLE) == []
    assert run(model, Descriptor.build(Opcode.FENCE, table=SPARE),
               reason=Reason.RESERVED_BITS) == []
    assert swap_run(model, Descriptor.swap((0,) * 8, 0, model.table_map),
                    reason=Reason.BAD_TABLE_MAP) == []
    assert not any(model.batch_error)

    # A rejected INSERT sets its region's flag only
    assert run(model, route(1, 0x0B, 8, 0x100, table=SPARE),
               reason=Reason.DUPLICATE_HANDLE) == []
    assert model.batch_error == [False, False, True, False, False, False, False, False]
    assert model.region_status_bits(SPARE) == REGION_STATUS_BATCH_ERROR

    # FLUSH_REGION that completes OK clears it; one that fails sets it
    assert run(model, Descriptor.flush(SPARE)) == []
    assert not any(model.batch_error)
    failed = Completion(index=0, opcode=Opcode.FLUSH_REGION, reason=Reason.DEVICE_ERROR)
    assert model.step(Descriptor.flush(SPARE), failed, 0, device_fault=True) == []
    assert model.batch_error[SPARE]
    assert model.regions[SPARE].degraded
    assert run(model, Descriptor.flush(SPARE)) == []
    assert not any(model.batch_error)

    # An unknown opcode counts when its table field names a region
    assert run(model, Descriptor.build(0x40, 3, 1), reason=Reason.UNKNOWN_OPCODE) == []
    assert run(model, Descriptor.build(0x40, 9, 1), reason=Reason.UNKNOWN_OPCODE) == []
    assert model.batch_error == [False, False, False, True, False, False, False, False]

    # A lone EXTENSION counts as well
    assert run(model, Descriptor.extension(5, 1), reason=Reason.ORPHAN_EXTENSION) == []
    assert model.batch_error[5]

    # A fetch error sets every flag
    cpl = Completion(index=7, reason=Reason.FETCH_ERROR)
    assert model.step(Descriptor.fence(), cpl, 7, fetch_error=True) == []
    assert all(model.batch_error)

    # Every region that moves to another table is cleared by a commit
    new_map = swap_entries(model.table_map, [(0, SPARE), (4, 6)])
    assert swap_run(model, Descriptor.swap(new_map, 0, model.table_map)) == []
    assert model.batch_error == [False, True, False, True, False, True, False, True]


def test_swap_commit_changes_lookups_at_one_point():
    model = make_swap_model()
    key = 0x0A010203
    assert run(model, route(1, 0x0A, 8, 0x100), slot=60) == []
    assert run(model, route(2, 0x0A01, 16, 0x200, table=SPARE), slot=120) == []
    assert run(model, Descriptor.insert(ACL, 3, 0x5, 0xF, 0x33, priority=1), slot=64) == []
    model.set_key_pool([(0, key), (SPARE, key), (ACL, 0x5), (3, 0x5)])
    old = model.expect_lookup(0, key)
    assert old == {(1, 0x100, Status.OK, 60)}
    assert model.expect_lookup(SPARE, key) == {(1, 0x200, Status.OK, 120)}
    versions = len(model.versions)

    # Route tables 0 and 2 and ACL tables 1 and 3 exchanged by one SWAP in [100, 140]
    new_map = swap_entries(model.table_map, [(0, SPARE), (ACL, 3)])
    desc = Descriptor.swap(new_map, {0, ACL}, model.table_map)
    assert swap_run(model, desc, start=100, end=140) == []
    assert len(model.versions) == versions + 1
    assert model.table_map == new_map
    assert model.table_map_word() == pack_table_map(new_map)
    assert model.expect_lookup(0, key) == {(1, 0x200, Status.OK, 120)}
    assert model.expect_lookup(SPARE, key) == old
    assert model.expect_lookup(ACL, 0x5) == {(0, 0xD3, Status.OK, 0)}
    assert model.expect_lookup(3, 0x5) == {(1, 0x33, Status.OK, 64)}

    # Either table inside the window, never a third answer, and never back
    checker = OrderingChecker(model)
    checker.add_result(90, 0, key, 1, 0x100, Status.OK, 60)
    checker.add_result(110, 0, key, 1, 0x100, Status.OK, 60)
    checker.add_result(111, 0, key, 0, 0xD0, Status.OK, 0)
    checker.add_result(112, ACL, 0x5, 0, 0xD3, Status.OK, 0)
    checker.add_result(113, 0, key, 1, 0x100, Status.OK, 60)
    checker.add_result(150, 0, key, 1, 0x200, Status.OK, 120)
    errors = checker.check()
    assert len(errors) == 2
    assert errors[0].startswith("search cycle 111 ")
    assert "search cycle 113 " in errors[1] and "already saw version" in errors[1]

    # The new ACL table seen first forbids the old route table on the other table
    checker = OrderingChecker(model)
    checker.add_result(105, 3, 0x5, 1, 0x33, Status.OK, 64)
    checker.add_result(106, 0, key, 1, 0x100, Status.OK, 60)
    assert len(checker.check()) == 1

    # Commands still name regions: an INSERT into region 0 changes table 2
    assert run(model, route(4, 0x0A0102, 24, 0x400), slot=50) == []
    assert model.expect_lookup(SPARE, key) == {(1, 0x400, Status.OK, 50)}
    assert model.expect_lookup(0, key) == {(1, 0x200, Status.OK, 120)}


def test_swap_equal_map_and_swap_back():
    model = make_swap_model()
    outside = Descriptor.insert(0, 1, 0xFF, 0xFF000000, 0x100)
    assert run(model, outside, reason=Reason.KEY_OUTSIDE_MASK) == []
    assert model.batch_error[0]
    versions = len(model.versions)

    # The same map: OK, no change, and the flag stays
    same = Descriptor.swap(model.table_map, {SPARE}, model.table_map)
    assert swap_run(model, same) == []
    assert len(model.versions) == versions
    assert model.batch_error[0]
    assert model.swaps_committed == 0

    # Swap region 0 out: its flag clears, and swapping back passes at once
    out = swap_entries(model.table_map, [(0, SPARE)])
    assert swap_run(model, Descriptor.swap(out, {0}, model.table_map), index=1) == []
    assert not model.batch_error[0]
    back = swap_entries(model.table_map, [(0, SPARE)])
    assert model.swap_reasons(Descriptor.swap(back, {0}, model.table_map)) == {Reason.OK}
    assert swap_run(model, Descriptor.swap(back, {0}, model.table_map), index=2) == []
    assert model.table_map == TABLE_MAP_IDENTITY
    assert model.swaps_committed == 2

    # A stale second SWAP built from the same reading changes nothing
    reading = model.table_map
    first = Descriptor.swap(swap_entries(reading, [(0, 6)]), 0, reading)
    second = Descriptor.swap(swap_entries(reading, [(SPARE, 7)]), 0, reading)
    assert swap_run(model, first, index=3) == []
    versions = len(model.versions)
    assert swap_run(model, second, index=4, reason=Reason.STALE_TABLE_MAP) == []
    assert swap_run(model, second, index=5) != []
    assert len(model.versions) == versions
    assert model.table_map == swap_entries(reading, [(0, 6)])


def test_swap_completion_fields():
    model = make_swap_model()
    desc = Descriptor.swap(model.table_map, 0, model.table_map)
    assert swap_run(model, desc, index=3) == []
    for name, value in (("handle", 1), ("slot", 2), ("moves", 1), ("priority", 4),
                        ("action", 5), ("key", 6), ("mask", 7), ("spare_bits", 1)):
        assert swap_run(model, desc, index=3, **{name: value}), name
    assert swap_run(model, desc, index=3, opcode=Opcode.FENCE)
    assert model.step(desc, Completion(index=5, opcode=Opcode.SWAP), 4)
    assert swap_run(model, desc, reason=Reason.BATCH_FAILED)


def test_wide_command_before_swap_misses_its_extension():
    model = make_wide_model()
    entries = Descriptor.wide_insert(WIDE, 5, 0x1, (1 << 280) - 1, 0x10)
    swap = Descriptor.swap(model.table_map, 0, model.table_map)
    head = completion(entries[0], reason=Reason.MISSING_EXTENSION, index=0)
    assert model.step(entries[0], head, 0) == []
    assert model.step(swap, Completion(index=1, opcode=Opcode.SWAP), 1) == []
    assert model.batch_error[WIDE]


def test_moves_after_a_swap_follow_the_map():
    model = make_swap_model()
    key = 0x0A010203
    # Region 0 full below the /8 so the /16 moves it, reached by table 2
    assert run(model, route(1, 0x0A, 8, 0x100), slot=0) == []
    model.set_key_pool([(0, key), (SPARE, key)])
    new_map = swap_entries(model.table_map, [(0, SPARE)])
    assert swap_run(model, Descriptor.swap(new_map, 0, model.table_map), start=10, end=20) == []
    for slot in range(1, 63):
        assert run(model, route(100 + slot, 0x0B0000 + slot, 24, slot), slot=slot) == []
    child = route(2, 0x0A01, 16, 0x200)
    _, plans, _ = model.insert_plans(0, child)
    assert plans == [Plan(0, ((0, 63),), "up")]
    plan = plans[0]
    before = len(model.versions) - 1
    assert run(model, child, slot=plan.slot, moves=len(plan.moves), start=100, end=200) == []
    # The table before the INSERT answers the moved /8 at either copy, under table 2
    answers = model.answer(before, SPARE, key)
    assert {a.slot for a in answers if a.hit} == {0, 63}
    assert model.expect_lookup(SPARE, key) == {(1, 0x200, Status.OK, plan.slot)}
    assert model.expect_lookup(0, key) == {(0, 0xD2, Status.OK, 0)}


def test_config_at_a_swap_of_wide_and_narrow_tables():
    model = make_wide_model()
    model.forget_history()
    new_map = swap_entries(model.table_map, [(0, WIDE)])
    desc = Descriptor.swap(new_map, 0, model.table_map)
    assert model.step(desc, Completion(index=0, opcode=Opcode.SWAP), 0, start=50, end=60) == []
    assert not model.config_at(40, 0).wide and model.config_at(61, 0).wide
    assert model.config_at(61, WIDE).acl is False
    try:
        model.config_at(55, 0)
    except Exception as error:
        assert "changes type" in str(error)
    else:
        raise AssertionError("a cycle inside the SWAP window must be refused")


def test_wide_command_and_its_extension_count_once():
    model = make_swap_model()
    for reg, value in (
        (RegionCsr.BASE, 192),
        (RegionCsr.SIZE, 16),
        (RegionCsr.CFG, region_cfg_word(True, True, 280, wide=True)),
    ):
        assert model.csr_write(region_csr(4, reg), value, RESP_OKAY) == []
    wide_region = 4

    # Refused wide READ: neither entry sets a flag
    read = Descriptor.wide_read(wide_region, 55)
    assert run_wide(model, read, reason=Reason.UNKNOWN_HANDLE) == []
    assert not any(model.batch_error)

    # EXTENSION naming another region: the command's region only
    insert, _ = Descriptor.wide_insert(wide_region, 56, 0x1, WIDE_FULL, 0x40)
    other = Descriptor.extension(3, 56, 0x1, KEY_MASK)
    assert model.step(insert, completion(insert, Reason.EXTENSION_MISMATCH, 2), 2) == []
    assert model.step(other, completion(other, Reason.EXTENSION_MISMATCH, 3, handle=56), 3) == []
    assert model.batch_error == [False, False, False, False, True, False, False, False]

    # Lone EXTENSION: the region its table field names, none past region 7
    lone = Descriptor.extension(SPARE, 57)
    assert run(model, lone, reason=Reason.ORPHAN_EXTENSION, index=4) == []
    assert run(model, Descriptor.extension(9, 58), reason=Reason.ORPHAN_EXTENSION, index=5) == []
    assert model.batch_error == [False, False, True, False, True, False, False, False]
    assert model.region_status_bits(3) == 0

    # Each flag decides an equal-map SWAP that commits its table
    for region in range(5):
        desc = Descriptor.swap(model.table_map, {region}, model.table_map)
        want = Reason.BATCH_FAILED if model.batch_error[region] else Reason.OK
        assert swap_run(model, desc, reason=want) == []
    assert model.batch_error == [False, False, True, False, True, False, False, False]


# Slots held after an INVALIDATE that failed every retry

HELD = 3
HELD_BASE = 512
HELD_SIZE = 4


def disable_word(acl=False, width=32):
    return region_cfg_word(False, acl, width)


def failed_flush(model, region, kept, index=0, start=100, end=200):
    """A FLUSH_REGION that completes DEVICE_ERROR, with the slots of `kept`
    failing every INVALIDATE retry."""
    flush = Descriptor.flush(region)
    failed = Completion(index=index, opcode=flush.opcode, reason=Reason.DEVICE_ERROR)
    assert model.step(flush, failed, index, start=start, end=end, device_fault=True) == []
    for slot in kept:
        assert model.hold_slot(slot) == region


def test_failed_flush_holds_a_free_slot():
    model = make_model()
    add_route_region(model, HELD, HELD_BASE, HELD_SIZE)
    assert run(model, route(1, 0x0A, 8, 0x100, table=HELD), slot=HELD_BASE + 3) == []
    assert run(model, route(2, 0x0A01, 16, 0x200, table=HELD), slot=HELD_BASE + 1, index=1) == []

    # The free slot 512 and the rule's slot 515 both fail: both stay used
    failed_flush(model, HELD, [HELD_BASE, HELD_BASE + 3], index=2)
    assert model.rules[HELD] == {} and model.stuck[HELD] == {HELD_BASE, HELD_BASE + 3}
    assert model.region_used(HELD) == 2
    assert model.region_status_word(HELD) >> 16 == 2
    assert model.regions[HELD].degraded and model.regions[HELD].fail_closed
    cfg = region_csr(HELD, RegionCsr.CFG)
    assert model.csr_write_responses(cfg, disable_word()) == {RESP_SLVERR}

    # A second flush that fails on 512 alone frees 515
    failed_flush(model, HELD, [HELD_BASE], index=3, start=300, end=400)
    assert model.stuck[HELD] == {HELD_BASE} and model.region_used(HELD) == 1
    assert model.csr_write_responses(cfg, disable_word()) == {RESP_SLVERR}

    # A clean flush frees it, and another region may then use the slots
    assert run(model, Descriptor.flush(HELD), index=4, start=500, end=600) == []
    assert model.region_used(HELD) == 0 and model.stuck[HELD] == set()
    assert model.csr_write(cfg, disable_word(), RESP_OKAY) == []
    assert model.region_holding(HELD_BASE) is None
    assert model.csr_write(cfg, region_cfg_word(True, True, 104), RESP_OKAY) == []
    assert run(model, Descriptor.insert(HELD, 5, 0x1, 0xF, 0x500), slot=HELD_BASE, index=5) == []


def test_failed_flush_of_a_wide_region_holds_one_slot_of_a_pair():
    model = make_wide_model(size=6)
    assert run_wide(model, wide_rule(80, 0, 0, 0x80, 1), slot=WIDE_BASE + 2) == []
    failed_flush(model, WIDE, [WIDE_BASE + 3], index=2)
    assert model.stuck[WIDE] == {WIDE_BASE + 3}
    assert model.region_used(WIDE) == 1
    assert model.free_units(WIDE) == [WIDE_BASE, WIDE_BASE + 4]
    cfg = region_csr(WIDE, RegionCsr.CFG)
    assert model.csr_write_responses(cfg, region_cfg_word(False, True, 280, wide=True)) == {RESP_SLVERR}
    assert run(model, Descriptor.flush(WIDE), index=3) == []
    assert model.region_used(WIDE) == 0
    assert model.free_units(WIDE) == [WIDE_BASE, WIDE_BASE + 2, WIDE_BASE + 4]


def test_failed_repair_in_a_region_holds_the_slot_until_a_flush():
    model = make_model()
    slot = 70
    assert model.region_holding(slot) == ACL
    assert model.free_slot_repair(slot, invalidate_failed=True, start=10, end=20) == RepairOutcome.FAILED
    assert model.stuck[ACL] == {slot} and model.region_used(ACL) == 1 and model.stray == []
    assert model.regions[ACL].degraded and model.regions[ACL].fail_closed
    assert model.expect_lookup(ACL, 0x5) == {(0, 0xF1, Status.FAIL_CLOSED, 0)}
    cfg = region_csr(ACL, RegionCsr.CFG)
    assert model.csr_write_responses(cfg, disable_word(True, 104)) == {RESP_SLVERR}

    # The degraded region's slots are not repaired, so only a flush frees it
    assert model.free_slot_repair(slot, invalidate_failed=False) == RepairOutcome.SKIPPED
    assert model.region_used(ACL) == 1
    assert run(model, Descriptor.flush(ACL), start=30, end=40) == []
    assert model.region_used(ACL) == 0
    assert model.csr_write_responses(cfg, disable_word(True, 104)) == {RESP_OKAY}

    # An empty region of one slot, full with its held slot alone
    lone = narrow_acl_model(size=1)
    assert lone.free_slot_repair(64, invalidate_failed=True) == RepairOutcome.FAILED
    assert lone.region_used(ACL) == 1 and lone.free_units(ACL) == []
    lone.set_region_flags(ACL, degraded=False, fail_closed=False)
    assert lone.expected_reasons(Descriptor.insert(ACL, 9, 0x1, 0xF, 0x9)) == {Reason.REGION_FULL}


def test_stray_slot_counts_in_a_region_enabled_over_it():
    model = make_model()
    slot = HELD_BASE + 2
    assert model.region_holding(slot) is None
    assert model.free_slot_repair(slot, invalidate_failed=True) == RepairOutcome.FAILED
    assert model.stray == [slot]
    assert all(model.region_used(region) == 0 for region in range(8))
    assert not any(cfg.degraded for cfg in model.regions)

    # Failing again changes nothing
    assert model.free_slot_repair(slot, invalidate_failed=True) == RepairOutcome.FAILED
    assert model.stray == [slot]

    # A region enabled over it counts it, cannot be disabled, and places no rule there
    add_route_region(model, HELD, HELD_BASE, HELD_SIZE)
    assert model.stray == [] and model.stuck[HELD] == {slot}
    assert model.region_used(HELD) == 1 and not model.regions[HELD].degraded
    cfg = region_csr(HELD, RegionCsr.CFG)
    assert model.csr_write_responses(cfg, disable_word()) == {RESP_SLVERR}
    assert run(model, route(1, 0x0A, 8, 0x100, table=HELD), slot=HELD_BASE + 3) == []
    assert run(model, route(2, 0x0B, 8, 0x200, table=HELD), slot=HELD_BASE + 1, index=1) == []
    errors = run(model, route(3, 0x0C, 8, 0x300, table=HELD), slot=slot, index=2)
    assert any("used" in error for error in errors)

    # Filled to its last free slot, the region is full
    full = make_model()
    full.hold_slot(slot)
    add_route_region(full, HELD, HELD_BASE, HELD_SIZE)
    for handle, place in ((1, 3), (2, 1), (3, 0)):
        desc = route(handle, 0x0A + handle, 8, 0x100 * handle, table=HELD)
        assert run(full, desc, slot=HELD_BASE + place, index=handle) == []
    assert full.region_used(HELD) == 4
    assert full.expected_reasons(route(4, 0x0F, 8, 0x400, table=HELD)) == {Reason.REGION_FULL}

    # A clean repair frees it in a region that is not degraded
    assert full.free_slot_repair(slot, invalidate_failed=False) == RepairOutcome.INVALIDATED
    assert full.region_used(HELD) == 3 and full.stuck[HELD] == set()
    assert run(full, route(4, 0x0F, 8, 0x400, table=HELD), slot=slot, index=4) == []

    # A stray slot outside the range of a region enabled elsewhere stays stray
    other = make_model()
    other.hold_slot(HELD_BASE + HELD_SIZE)
    add_route_region(other, HELD, HELD_BASE, HELD_SIZE)
    assert other.stray == [HELD_BASE + HELD_SIZE] and other.region_used(HELD) == 0


def test_stray_slot_freed_by_a_flush_of_the_region_enabled_over_it():
    model = make_model()
    model.hold_slot(HELD_BASE)
    add_route_region(model, HELD, HELD_BASE, HELD_SIZE)
    assert model.region_used(HELD) == 1
    assert run(model, Descriptor.flush(HELD)) == []
    assert model.region_used(HELD) == 0 and model.stray == []
    assert model.csr_write(region_csr(HELD, RegionCsr.CFG), disable_word(), RESP_OKAY) == []


def test_ninth_stray_slot_refuses_enables():
    model = make_model()
    strays = list(range(1000, 1008))
    for slot in strays:
        assert model.free_slot_repair(slot, invalidate_failed=True) == RepairOutcome.FAILED
    assert model.stray == strays and model.stray_full() and not model.enable_refused

    # A ninth slot outside every region is repaired; a clean INVALIDATE keeps nothing
    ninth = 990
    assert model.free_slot_repair(ninth, invalidate_failed=False) == RepairOutcome.INVALIDATED
    assert ninth not in model.kept_slots() and not model.enable_refused
    for reg, value in ((RegionCsr.BASE, HELD_BASE), (RegionCsr.SIZE, HELD_SIZE)):
        assert model.csr_write(region_csr(HELD, reg), value, RESP_OKAY) == []
    cfg = region_csr(HELD, RegionCsr.CFG)
    assert model.csr_write_responses(cfg, region_cfg_word(True, False, 32)) == {RESP_OKAY}

    # A failed one keeps it, counted in no region, and refuses every later enable
    assert model.free_slot_repair(ninth, invalidate_failed=True) == RepairOutcome.FAILED
    assert ninth in model.kept_slots() and ninth not in model.stray and model.enable_refused
    assert all(model.region_used(region) == 0 for region in range(2, 8))
    assert model.csr_write_responses(cfg, region_cfg_word(True, False, 32)) == {RESP_SLVERR}

    # Freeing slots does not lift the refusal; a listed slot is repaired as before
    assert model.free_slot_repair(strays[3], invalidate_failed=True) == RepairOutcome.FAILED
    assert model.free_slot_repair(strays[0], invalidate_failed=False) == RepairOutcome.INVALIDATED
    assert model.free_slot_repair(ninth, invalidate_failed=False) == RepairOutcome.INVALIDATED
    assert model.stray == strays[1:] and ninth not in model.kept_slots()
    assert model.csr_write_responses(cfg, region_cfg_word(True, False, 32)) == {RESP_SLVERR}
    assert model.free_slot_repair(10, invalidate_failed=False) == RepairOutcome.INVALIDATED


# Kept slots in ACL bands, their device entries, and the start-up sweep

KEPT_REGION = 5
KEPT_BASE = 1630
KEPT_SIZE = 16
KEPT_SLOT = 1632
KEPT_KEY = 0x5A5A_1234
EXACT = (1 << 140) - 1


def kept_words(key, region=KEPT_REGION):
    """Device words of a narrow entry {1'b0, region, key} with an all-ones mask."""
    return (region << 140) | key, (0xF << 140) | EXACT


def add_acl_region(model, region, base, size, width=140, wide=False):
    for reg, value in (
        (RegionCsr.BASE, base),
        (RegionCsr.SIZE, size),
        (RegionCsr.DEFAULT_ACTION, 0xD0 + region),
        (RegionCsr.FAIL_ACTION, 0xF0 + region),
        (RegionCsr.CFG, region_cfg_word(True, True, width, wide=wide)),
    ):
        assert model.csr_write(region_csr(region, reg), value, RESP_OKAY) == []


def stray_in_band_model():
    """The kept slot 1632 as a stray slot that region 5 (1630 to 1645) takes at its enable."""
    model = AtcModel()
    assert model.free_slot_repair(KEPT_SLOT, invalidate_failed=True) == RepairOutcome.FAILED
    model.set_kept_word(KEPT_SLOT, *kept_words(KEPT_KEY))
    add_acl_region(model, KEPT_REGION, KEPT_BASE, KEPT_SIZE)
    assert model.stuck[KEPT_REGION] == {KEPT_SLOT} and model.region_used(KEPT_REGION) == 1
    return model


def acl_insert(handle, priority, key=None):
    key = 0x1000 + handle if key is None else key
    return Descriptor.insert(KEPT_REGION, handle, key, EXACT, 0xA000 + handle, priority)


def test_kept_slot_is_passed_over_by_acl_moves():
    model = stray_in_band_model()
    steps = [
        (1, 1, KEPT_BASE, 0), (2, 1, KEPT_BASE + 1, 0), (3, 1, KEPT_BASE + 3, 0),
        (4, 0, KEPT_BASE, 1), (5, 0, KEPT_BASE + 1, 1),
    ]
    for index, (handle, priority, slot, moves) in enumerate(steps):
        assert run(model, acl_insert(handle, priority), slot=slot, moves=moves, index=index) == []
    assert model.last_moves == ((KEPT_BASE + 1, KEPT_BASE + 5),)

    # The sixth rule goes above the kept slot, whose band neighbour moves up
    sixth = acl_insert(6, 0)
    free, plans, _ = model.insert_plans(KEPT_REGION, sixth)
    assert free == [] and plans == [Plan(1633, ((1633, 1636),), "up")]
    wrong = copy.deepcopy(model)
    assert run(wrong, sixth, slot=KEPT_SLOT, moves=1, index=5) != []
    assert run(model, sixth, slot=1633, moves=1, index=5) == []
    assert run(model, acl_insert(7, 0), slot=1634, moves=1, index=6) == []
    assert model.last_moves == ((1634, 1637),)
    assert model.ordering_errors(KEPT_REGION) == []
    assert model.region_used(KEPT_REGION) == 8 and KEPT_SLOT in model.used_slots(KEPT_REGION)


def test_kept_slot_at_the_top_of_a_band_moving_down():
    model = stray_in_band_model()
    # Priority 0 at 1631 and 1633 around the kept slot, priority 1 above, priority 2 to the top
    placed = [(1, 0, 1631), (2, 0, 1633), (3, 1, 1634), (4, 1, 1635)]
    placed += [(5 + n, 2, 1636 + n) for n in range(10)]
    for index, (handle, priority, slot) in enumerate(placed):
        assert run(model, acl_insert(handle, priority), slot=slot, index=index) == []
    assert model.free_units(KEPT_REGION) == [KEPT_BASE]

    # A priority 1 rule: no room above, so the last rule of band 0 moves down past the kept slot
    desc = acl_insert(20, 1)
    free, plans, _ = model.insert_plans(KEPT_REGION, desc)
    assert free == [] and plans == [Plan(1633, ((1633, KEPT_BASE),), "down")]
    assert run(model, desc, slot=1633, moves=1, index=20) == []
    assert model.rule_by_handle(2).slot == KEPT_BASE
    assert model.expected_reasons(acl_insert(21, 1)) == {Reason.REGION_FULL}


def test_kept_pair_slot_in_a_wide_band():
    model = make_wide_model(size=10)
    tail = WIDE_BASE + 3
    model.hold_slot(tail)
    assert model.free_units(WIDE) == [WIDE_BASE, WIDE_BASE + 4, WIDE_BASE + 6, WIDE_BASE + 8]
    assert run_wide(model, wide_rule(90, 1, WIDE_FULL, 0x90, 0), slot=WIDE_BASE) == []
    assert run_wide(model, wide_rule(91, 2, WIDE_FULL, 0x91, 1), slot=WIDE_BASE + 4, index=2) == []
    assert run_wide(model, wide_rule(92, 3, WIDE_FULL, 0x92, 1), slot=WIDE_BASE + 6, index=4) == []

    # A priority 0 rule: the pair of the kept tail is neither free nor in band 1, so the
    # first pair of band 1 moves up and the new rule takes it
    desc = Descriptor.wide_insert(WIDE, 93, 4, WIDE_FULL, 0x93, 0)
    free, plans, _ = model.insert_plans(WIDE, WideCommand.join(*desc))
    assert free == [] and plans == [Plan(WIDE_BASE + 4, ((WIDE_BASE + 4, WIDE_BASE + 8),), "up")]
    wrong = copy.deepcopy(model)
    assert run_wide(wrong, desc, slot=WIDE_BASE + 2, moves=1, index=6) != []
    assert run_wide(model, desc, slot=WIDE_BASE + 4, moves=1, index=6) == []
    assert model.ordering_errors(WIDE) == [] and model.region_used(WIDE) == 9
    desc = Descriptor.wide_insert(WIDE, 94, 5, WIDE_FULL, 0x94, 0)
    assert model.expected_reasons(desc[0], extension=desc[1]) == {Reason.REGION_FULL}


def test_lookup_meets_a_kept_slot():
    model = stray_in_band_model()
    closed = {(0, 0xF5, Status.FAIL_CLOSED, 0)}
    assert model.expect_lookup(KEPT_REGION, KEPT_KEY) == closed
    assert model.expect_lookup(KEPT_REGION, KEPT_KEY + 1) == {(0, 0xD5, Status.OK, 0)}

    # A rule below the kept slot answers, one above it does not
    assert run(model, Descriptor.insert(KEPT_REGION, 1, KEPT_KEY, EXACT, 0xA1, 1), slot=1633) == []
    assert model.expect_lookup(KEPT_REGION, KEPT_KEY) == closed
    assert run(model, Descriptor.insert(KEPT_REGION, 2, KEPT_KEY, EXACT, 0xA2, 0), slot=1631,
               index=1) == []
    assert model.expect_lookup(KEPT_REGION, KEPT_KEY) == {(1, 0xA2, Status.OK, 1631)}

    # Earlier rows first, and the device contents unknown accept both
    assert model.expect_lookup(KEPT_REGION, KEPT_KEY, parity_ok=False) == {(0, 0xF5, Status.KEY_PARITY, 0)}
    model.set_region_flags(KEPT_REGION, flush_active=True)
    assert model.expect_lookup(KEPT_REGION, 0x77) == {(0, 0xD5, Status.OK, 0)}
    model.set_region_flags(KEPT_REGION, flush_active=False)
    model.set_kept_unknown(KEPT_SLOT)
    assert model.expect_lookup(KEPT_REGION, 0x77) == {(0, 0xD5, Status.OK, 0)} | closed
    assert model.expect_lookup(KEPT_REGION, KEPT_KEY) == {(1, 0xA2, Status.OK, 1631)}
    model.clear_kept_word(KEPT_SLOT)
    assert model.expect_lookup(KEPT_REGION, 0x77) == {(0, 0xD5, Status.OK, 0)}

    # A clean repair frees the slot, and the device holds it invalid
    model.set_kept_word(KEPT_SLOT, *kept_words(0x77))
    assert model.expect_lookup(KEPT_REGION, 0x77) == closed
    assert model.free_slot_repair(KEPT_SLOT, invalidate_failed=False) == RepairOutcome.INVALIDATED
    assert model.expect_lookup(KEPT_REGION, 0x77) == {(0, 0xD5, Status.OK, 0)}
    assert model.kept_words == {}


def test_lookup_hit_outside_the_region_range():
    model = AtcModel()
    model.hold_slot(300)
    model.set_kept_word(300, *kept_words(KEPT_KEY, region=6))
    add_acl_region(model, 6, 400, 16)
    assert model.stray == [300]
    closed = {(0, 0xF6, Status.FAIL_CLOSED, 0)}
    assert model.expect_lookup(6, KEPT_KEY) == closed
    assert run(model, Descriptor.insert(6, 1, 0, 0, 0xB1, 3), slot=405) == []
    assert model.expect_lookup(6, KEPT_KEY) == closed
    assert model.expect_lookup(6, KEPT_KEY ^ 1) == {(1, 0xB1, Status.OK, 405)}
    # Another region's search word never matches the entry
    add_acl_region(model, 7, 500, 16)
    assert model.expect_lookup(7, KEPT_KEY) == {(0, 0xD7, Status.OK, 0)}


def test_lookup_meets_a_kept_wide_pair():
    model = make_wide_model(size=8)
    key = (0x1234 << 140) | 0x5678
    head, tail = WIDE_BASE + 2, WIDE_BASE + 3
    head_words = ((WIDE << 140) | 0x1234, (0xF << 140) | EXACT)
    tail_words = ((1 << 143) | (WIDE << 140) | 0x5678, (0xF << 140) | EXACT)
    model.hold_slot(tail)
    model.set_kept_word(tail, *tail_words)
    # A lone valid tail matches nothing
    assert model.expect_lookup(WIDE, key) == {(0, 0xD2, Status.OK, 0)}
    model.hold_slot(head)
    model.set_kept_word(head, *head_words)
    assert model.expect_lookup(WIDE, key) == {(0, 0xF2, Status.FAIL_CLOSED, 0)}
    assert run_wide(model, wide_rule(95, key, WIDE_FULL, 0x95, 0), slot=WIDE_BASE) == []
    assert model.expect_lookup(WIDE, key) == {(1, 0x95, Status.OK, WIDE_BASE)}
    assert model.expect_lookup(WIDE, key ^ 1) == {(0, 0xD2, Status.OK, 0)}


def test_kept_slot_between_the_copies_of_a_move():
    model = stray_in_band_model()
    rule_key = 0x99
    model.set_kept_word(KEPT_SLOT, (KEPT_REGION << 140), (0xF << 140))
    model.set_key_pool([(KEPT_REGION, rule_key)])
    assert run(model, Descriptor.insert(KEPT_REGION, 1, rule_key, EXACT, 0xA1, 1), slot=1630,
               start=100, end=200) == []
    assert run(model, Descriptor.insert(KEPT_REGION, 2, 0x98, EXACT, 0xA2, 0), slot=1630, moves=1,
               index=1, start=300, end=400) == []
    assert model.last_moves == ((1630, 1631),)
    # The whole region matches the kept entry, which sits above both copies
    assert model.expect_lookup(KEPT_REGION, rule_key) == {(1, 0xA1, Status.OK, 1631)}
    before = model.answer(len(model.versions) - 2, KEPT_REGION, rule_key)
    assert (1, 0xA1, Status.OK, 1630) in before and (1, 0xA1, Status.OK, 1631) in before
    assert (0, 0xF5, Status.FAIL_CLOSED, 0) not in before
    model.set_key_pool([])
    # A move of a rule from below the kept slot to above it accepts either answer on the way
    assert run(model, Descriptor.insert(KEPT_REGION, 3, 0x97, EXACT, 0xA3, 0), slot=1631, moves=1,
               index=2, start=500, end=600) == []
    assert model.last_moves == ((1631, 1633),)
    during = model.answer(len(model.versions) - 2, KEPT_REGION, rule_key)
    assert (0, 0xF5, Status.FAIL_CLOSED, 0) in during and (1, 0xA1, Status.OK, 1631) in during
    assert model.expect_lookup(KEPT_REGION, rule_key) == {(0, 0xF5, Status.FAIL_CLOSED, 0)}

    # The ordering checker takes the fail-closed answer only inside the window
    checker = OrderingChecker(model)
    checker.add_result(550, KEPT_REGION, rule_key, 0, 0xF5, Status.FAIL_CLOSED, 0)
    checker.add_result(700, KEPT_REGION, rule_key, 0, 0xF5, Status.FAIL_CLOSED, 0)
    assert checker.check() == []
    checker.add_result(800, KEPT_REGION, rule_key, 1, 0xA1, Status.OK, 1633)
    assert len(checker.check()) == 1


def sweep_passes(plan):
    """Failed slots of each of four passes from {slot: four booleans}."""
    return [{slot for slot, fails in plan.items() if fails[number]} for number in range(4)]


def test_start_up_sweep_keeps_slots():
    model = AtcModel()
    add_acl_region(model, KEPT_REGION, 297, 16)
    model.csr_write(Csr.CTRL, 1, RESP_OKAY)
    model.begin_sweep()
    cfg = region_csr(KEPT_REGION, RegionCsr.CFG)
    assert model.csr_write_responses(cfg, region_cfg_word(False, True, 140)) == {RESP_SLVERR}
    assert model.csr_write_responses(region_csr(6, RegionCsr.CFG), region_cfg_word(True, True, 140)) \
        == {RESP_SLVERR}
    plan = {308: (1, 1, 1, 1), 1000: (1, 1, 1, 1), 50: (0, 0, 0, 1), 60: (1, 1, 1, 0)}
    assert model.end_sweep(sweep_passes(plan)) == [308, 1000]
    assert model.stuck[KEPT_REGION] == {308} and model.stray == [1000]
    assert model.region_used(KEPT_REGION) == 1 and not model.regions[KEPT_REGION].degraded
    assert not model.enable_refused and not model.sweep_running
    assert model.csr_write_responses(cfg, region_cfg_word(False, True, 140)) == {RESP_SLVERR}
    for handle in range(15):
        slot = 297 + handle + (handle >= 11)
        assert run(model, Descriptor.insert(KEPT_REGION, handle, 0x300 + handle, EXACT, 0xA0, 2),
                   slot=slot, index=handle) == []
    assert model.expected_reasons(acl_insert(20, 2)) == {Reason.REGION_FULL}

    # A clean repair frees the slot, which the next rule then takes
    assert model.free_slot_repair(308, invalidate_failed=False) == RepairOutcome.INVALIDATED
    assert model.region_used(KEPT_REGION) == 15
    assert run(model, acl_insert(20, 2), slot=308, index=20) == []

    # A region enabled later over the stray slot counts it
    add_acl_region(model, 6, 992, 16)
    assert model.stray == [] and model.region_used(6) == 1


def test_sweep_follows_slots_from_pass_to_pass():
    # A clean pass ends the sweep with nothing kept
    model = AtcModel()
    assert model.end_sweep([{5}, {5}, set()]) == [] and model.kept_slots() == set()

    # Seventeen failures in the first pass: the second pass follows its own two
    many = {100 * n for n in range(17)}
    model = AtcModel()
    assert model.end_sweep([many, {100, 700}, {100, 700}, {100, 700, 900}]) == [100, 700]
    assert model.stray == [100, 700] and not model.enable_refused

    # Seventeen failures in every pass: nothing can be told, so enables are
    # refused and every region, enabled or not, is degraded and fail-closed
    model = AtcModel()
    add_acl_region(model, 0, 0, 2048)
    assert model.end_sweep([many] * 4) == [] and model.enable_refused
    assert model.csr_write_responses(region_csr(1, RegionCsr.CFG), region_cfg_word(True, True, 140)) \
        == {RESP_SLVERR}
    assert all(cfg.degraded and cfg.fail_closed for cfg in model.regions)
    insert = Descriptor.insert(0, 20, 0x1234, EXACT, 0xA0, 2)
    assert model.expected_reasons(insert) == {Reason.REGION_DEGRADED}
    assert [option.status for option in model.expect_lookup(0, 0x1234)] == [Status.FAIL_CLOSED]
    model.apply_flush(0)
    assert not model.regions[0].degraded and model.regions[1].degraded and model.enable_refused
    assert model.expected_reasons(insert) == {Reason.OK}

    # Sixteen are followed
    model = AtcModel()
    add_acl_region(model, 0, 0, 2048)
    sixteen = set(sorted(many)[:16])
    assert model.end_sweep([sixteen] * 4) == sorted(sixteen) and not model.enable_refused
    assert model.region_used(0) == 16


def test_ninth_sweep_stray_refuses_every_enable():
    eight = AtcModel()
    add_acl_region(eight, 0, 0, 16)
    slots = [5] + [1000 + 10 * n for n in range(8)]
    eight.end_sweep([set(slots)] * 4)
    assert len(eight.stray) == 8 and not eight.enable_refused
    assert eight.stuck[0] == {5}
    add_acl_region(eight, 1, 2000, 16)

    nine = AtcModel()
    nine.end_sweep([{1000 + 10 * n for n in range(9)}] * 4)
    assert len(nine.stray) == 8 and nine.enable_refused and len(nine.kept_slots()) == 9
    for region, base in ((0, 0), (1, 1000), (2, 3000)):
        for reg, value in ((RegionCsr.BASE, base), (RegionCsr.SIZE, 16)):
            assert nine.csr_write(region_csr(region, reg), value, RESP_OKAY) == []
        cfg = region_csr(region, RegionCsr.CFG)
        assert nine.csr_write_responses(cfg, region_cfg_word(True, True, 140)) == {RESP_SLVERR}
        assert nine.csr_write_responses(cfg, region_cfg_word(False, True, 140)) == {RESP_OKAY}
    # Freeing slots does not lift the refusal
    assert nine.free_slot_repair(1080, invalidate_failed=False) == RepairOutcome.INVALIDATED
    assert nine.free_slot_repair(1000, invalidate_failed=False) == RepairOutcome.INVALIDATED
    assert nine.enable_refused and len(nine.kept_slots()) == 7
    assert AtcModel().enable_refused is False
