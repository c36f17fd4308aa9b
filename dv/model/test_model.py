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
from atc_model import AtcModel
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
    assert reasons(Descriptor.flush(ROUTE)) == {Reason.UNSUPPORTED}
    assert reasons(Descriptor.fence()) == {Reason.OK}

    # Rejections leave the table as it was
    assert run(model, route(9, 0x0A, 8, 0x900), reason=Reason.DUPLICATE_PREFIX) == []
    assert run(model, Descriptor.delete(ROUTE, 2), reason=Reason.HANDLE_REGION) == []
    assert len(model.versions) == versions
    assert model.expect_lookup(ROUTE, 0x0A000000) == {(1, 0x100, Status.OK, 10)}

    # A wrong reason is reported
    assert run(model, Descriptor.delete(ROUTE, 2), reason=Reason.OK, slot=64)


def test_region_full_and_no_placement():
    model = make_model()
    for i in range(15):
        assert run(model, Descriptor.insert(ACL, 100 + i, 0, 0, i, priority=i), slot=64 + i) == []
    assert model.expected_reasons(Descriptor.insert(ACL, 200, 0, 0, 1, priority=0)) == {
        Reason.NO_PLACEMENT
    }
    assert model.expected_reasons(Descriptor.insert(ACL, 200, 0, 0, 1, priority=20)) == {
        Reason.OK
    }
    assert run(model, Descriptor.insert(ACL, 200, 0, 0, 1, priority=20), slot=79) == []
    assert model.expected_reasons(Descriptor.insert(ACL, 201, 0, 0, 1, priority=30)) == {
        Reason.REGION_FULL
    }

    # Route: /8 at 1 and /16 at 0 leave no room for a /24 below both
    assert run(model, route(1, 0x0A, 8, 1), slot=1) == []
    assert run(model, route(2, 0x0A01, 16, 2), slot=0) == []
    assert model.expected_reasons(route(3, 0x0A0102, 24, 3)) == {Reason.NO_PLACEMENT}
    assert model.expected_reasons(route(3, 0x0B02, 16, 3)) == {Reason.OK}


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
