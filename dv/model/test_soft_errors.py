# Soft error rules of the reference model

from dataclasses import dataclass, replace

from atc_defs import Completion, Descriptor, Reason, Status
from atc_soft_errors import ACTION, BAND, HANDLE, SHADOW, TRIE, SoftErrors
from test_model import ACL, ROUTE, add_route_region, make_model, route


@dataclass
class Record:
    code: int
    region: int
    region_valid: bool
    slot: int
    detail: int


def loaded():
    model = make_model()
    model.set_key_pool([(ROUTE, 0x0A000001), (ROUTE, 0x0B000001)])
    desc = route(1, 0x0A, 8, 0x100)
    cpl = Completion(index=0, opcode=desc.opcode, reason=Reason.OK, handle=1, slot=20)
    assert model.step(desc, cpl, 0, start=0, end=10) == []
    return model, SoftErrors(model)


def answer(model, soft, key):
    version = len(model.versions) - 1
    return soft.transform(version, ROUTE, model.answer(version, ROUTE, key))


def test_scope_by_ram():
    model, soft = loaded()
    action = soft.plant(ACTION, 20, True, 11, 11)
    assert soft.scope(action) == ({ROUTE}, ROUTE)
    assert soft.scope(soft.plant(SHADOW, 70, True, 12, 12)) == ({ACL}, ACL)
    assert soft.scope(soft.plant(HANDLE, 1, True, 13, 13)) == ({ROUTE, ACL}, None)
    assert soft.scope(soft.plant(BAND, ACL * 256 + 9, True, 14, 14)) == ({ACL}, ACL)
    assert soft.scope(soft.plant(TRIE, 8000, True, 15, 15)) == ({ROUTE}, None)
    assert soft.may_degrade() == {ROUTE, ACL}


def test_corrected_word_changes_nothing():
    model, soft = loaded()
    soft.plant(ACTION, 20, False, 11, 11)
    assert soft.may_degrade() == set()
    assert answer(model, soft, 0x0A000001) == {(1, 0x100, Status.OK, 20)}
    delete = Descriptor.delete(ROUTE, 1)
    assert soft.reasons(delete, {Reason.OK}, soft.may_degrade()) == {Reason.OK}


def test_uncorrectable_action_until_rewritten():
    model, soft = loaded()
    soft.plant(ACTION, 20, True, 11, 11)
    assert answer(model, soft, 0x0A000001) == {(0, 0xF0, Status.ECC, 0)}
    assert answer(model, soft, 0x0B000001) == {(0, 0xD0, Status.OK, 0)}

    # MODIFY_ACTION writes the word: the new table reads the new action
    modify = Descriptor.modify(ROUTE, 1, 0x155)
    before = dict(model.rules[ROUTE])
    cpl = Completion(index=1, opcode=modify.opcode, reason=Reason.OK, handle=1, slot=20)
    assert model.step(modify, cpl, 1, start=20, end=30) == []
    soft.note_command(modify, cpl, (), None, before)
    assert answer(model, soft, 0x0A000001) == {(1, 0x155, Status.OK, 20)}
    assert soft.transform(len(model.versions) - 2, ROUTE,
                          model.answer(len(model.versions) - 2, ROUTE, 0x0A000001)) == {(0, 0xF0, Status.ECC, 0)}
    assert soft.pending() == []


def test_degradable_region_refuses():
    model, soft = loaded()
    soft.plant(BAND, ROUTE * 256 + 3, True, 11, 11)
    degradable = soft.may_degrade()
    delete = Descriptor.delete(ROUTE, 1)
    assert soft.reasons(delete, {Reason.OK}, degradable) == {Reason.OK, Reason.REGION_DEGRADED}
    read = Descriptor.read(ROUTE, 1)
    assert soft.reasons(read, {Reason.OK}, degradable) == {Reason.OK}
    bad = Descriptor.delete(ROUTE, 1)
    assert soft.reasons(bad, {Reason.RESERVED_BITS}, degradable) == {Reason.RESERVED_BITS}
    assert soft.reasons(Descriptor.delete(ACL, 5), {Reason.UNKNOWN_HANDLE}, degradable) == {Reason.UNKNOWN_HANDLE}


def test_commands_that_may_fail_ecc():
    model, soft = loaded()
    soft.plant(SHADOW, 20, True, 11, 11)
    assert soft.may_fail_ecc(Descriptor.read(ROUTE, 1))
    assert not soft.may_fail_ecc(Descriptor.read(ACL, 1))
    assert not soft.may_fail_ecc(Descriptor.flush(ROUTE))
    soft.plant(HANDLE, 7, True, 12, 12)
    assert soft.may_fail_ecc(Descriptor.read(ACL, 7))
    assert not soft.may_fail_ecc(Descriptor.read(ACL, 8))
    assert not soft.only_trie_explains(Descriptor.read(ROUTE, 1))

    # A route INSERT failed by the trie alone met the free list
    soft.plant(TRIE, 8000, True, 13, 13)
    assert not soft.only_trie_explains(route(9, 0x0C, 8, 0x900))
    fresh = SoftErrors(model)
    fresh.plant(TRIE, 8000, True, 13, 13)
    assert fresh.only_trie_explains(route(9, 0x0C, 8, 0x900))
    assert not fresh.only_trie_explains(route(9, 0x0C, 8, 0x900, table=ACL))


def test_flush_rewrites_the_region():
    model, soft = loaded()
    inside = soft.plant(SHADOW, 30, True, 11, 11)
    outside = soft.plant(ACTION, 70, True, 12, 12)
    band = soft.plant(BAND, ROUTE * 256 + 1, True, 13, 13)
    trie = soft.plant(TRIE, 8100, True, 14, 14)
    model.apply_flush(ROUTE, 20, 30)
    soft.note_flush(ROUTE)
    assert inside.healed is not None and band.healed is not None
    assert outside.pending and trie.pending


def test_records_against_planted_words():
    model, soft = loaded()
    soft.plant(ACTION, 20, True, 11, 11)
    soft.plant(SHADOW, 70, True, 12, 12)
    soft.plant(BAND, ACL * 256 + 9, True, 13, 13)
    assert soft.explain_record(Record(0x06, ROUTE, True, 20, 0)) is None
    assert soft.explain_record(Record(0x06, ROUTE, True, 20, 0x1234), tags={0x1234}) is None
    assert soft.explain_record(Record(0x06, ROUTE, True, 20, 0x1234)) is not None
    assert soft.explain_record(Record(0x06, ROUTE, True, 21, 0)) is not None
    assert soft.explain_record(Record(0x06, ACL, True, 20, 0)) is not None
    assert soft.explain_record(Record(0x07, ACL, True, 70, 1)) is None
    assert soft.explain_record(Record(0x07, ACL, True, 70, 3)) is not None
    assert soft.explain_record(Record(0x14, ACL, True, 70, 0)) is None
    assert soft.explain_record(Record(0x14, ACL, True, 71, 0)) is not None
    assert soft.explain_record(Record(0x0A, ACL, True, 0, 0x009)) is None
    assert soft.explain_record(Record(0x0A, ACL, True, 0, 0x00A)) is not None
    assert soft.explain_record(Record(0x0A, ACL, True, 75, 0x503)) is None
    assert soft.explain_record(Record(0x0A, ACL, True, 75, 0x703)) is not None
    assert soft.explain_record(Record(0x08, 0, False, 4, 0)) is not None
    assert soft.explain_record(Record(0x09, 0, False, 0, 12)) is not None
    assert all(word.met for word in soft.words)


def test_moved_copy_reads_its_new_action():
    model, soft = loaded()
    soft.plant(ACTION, 30, True, 11, 11)
    version = len(model.versions) - 1

    # The rule at slot 20 moves to slot 30, the word the move writes first
    model._widen_moved(ROUTE, [(model.rules[ROUTE][1], replace(model.rules[ROUTE][1], slot=30))])
    options = soft.transform(version, ROUTE, model.answer(version, ROUTE, 0x0A000001))
    assert options == {(1, 0x100, Status.OK, 20), (1, 0x100, Status.OK, 30)}


def test_ecc_error_insert_keeps_its_moves():
    model = make_model()
    add_route_region(model, 2, 80, 6)
    for handle, (prefix, length, slot) in enumerate(
        [(0x0A, 8, 85), (0x0A01, 16, 84), (0x0A0102, 24, 83), (0x0B, 8, 81), (0x0C, 8, 82)]
    ):
        desc = route(20 + handle, prefix, length, 0x20 + handle, table=2)
        cpl = Completion(opcode=desc.opcode, reason=Reason.OK, handle=desc.handle, slot=slot)
        assert model.step(desc, cpl, 0) == []
    top = route(30, 0x0, 4, 0x30, table=2)
    cpl = Completion(opcode=top.opcode, reason=Reason.ECC_ERROR, handle=top.handle, moves=2)
    assert model.step(top, cpl, 0, ecc_fault=True) == []
    assert {h: r.slot for h, r in model.rules[2].items()} == {20: 85, 21: 83, 22: 80, 23: 81, 24: 82}
    assert model.rule_by_handle(30) is None
