import random
import time

import pytest

from skmodel import builder, geometry, rulegen
from skmodel.fields import RESET_ACTION, Action, Key, Result, Rule, ipv4_prefix
from skmodel.refmodel import LATENCY, ModelError, RefModel, linear_winner

FAIL = Action(verdict=0, flow_mark=0xDEAD)
PERMIT = Action(verdict=1)
DROP = Action(verdict=0)
QUEUE = Action(verdict=2, queue=9)
MIRROR = Action(verdict=1, mirror=1, rate_class=3)


def host_rule(address, priority, rule_id, **others):
    value, length = ipv4_prefix(address, 32)
    return Rule(src_value=value, src_len=length, priority=priority, rule_id=rule_id, **others)


def model(**changes):
    settings = dict(profiles=4, trees=4, leaf_size=8, rules=1024, spill=16)
    settings.update(changes)
    return RefModel(**settings)


def test_reset_state_gives_reset_default():
    result = model().classify(Key(tag=0x1234), 0)
    assert result == Result(tag=0x1234, action=RESET_ACTION)
    assert result.to_int() == 0x1234 | 3 << 35


def test_bad_profile():
    reference = model()
    reference.set_fail_action(FAIL, 5)
    reference.commit(0, 1, trees={0: [(Rule(rule_id=3), PERMIT)]})
    result = reference.classify(Key(profile=4, tag=7), 10)
    assert result == Result(tag=7, err_bad_key=1, action=FAIL)
    assert reference.classify(Key(profile=63, tag=7), 4).action == RESET_ACTION


def test_priority_then_rule_id():
    reference = model()
    rules = [
        (host_rule(0x0A000001, 20, 1), DROP),
        (Rule(priority=20, rule_id=9), PERMIT),
        (host_rule(0x0A000001, 30, 0), QUEUE),
    ]
    reference.commit(1, 0, trees={0: rules[:2], 2: rules[2:]})
    key = Key(src_addr=0x0A000001, ipv4=1, profile=1)
    assert reference.classify(key, 1) == Result(rule_id=1, hit=1, action=DROP)
    assert reference.classify(key.replace(src_addr=0x0A000002), 1) == Result(rule_id=9, hit=1, action=PERMIT)
    reference.commit(1, 5, trees={0: [(Rule(priority=20, rule_id=0), MIRROR)]})
    assert reference.classify(key, 5) == Result(rule_id=0, hit=1, action=MIRROR)


def test_spill_wins_equal_rank_only():
    reference = model()
    tree_rule = host_rule(0x0A000001, 50, 77)
    reference.commit(0, 0, trees={1: [(tree_rule, DROP)]}, spill=[(tree_rule, PERMIT)])
    key = Key(src_addr=0x0A000001, ipv4=1)
    assert reference.classify(key, 0) == Result(rule_id=77, hit=1, spill_hit=1, action=PERMIT)
    reference.commit(0, 3, spill=[(tree_rule.replace(priority=51), PERMIT)])
    assert reference.classify(key, 3) == Result(rule_id=77, hit=1, action=DROP)
    reference.commit(0, 4, spill=[(tree_rule.replace(rule_id=76), QUEUE)])
    assert reference.classify(key, 4) == Result(rule_id=76, hit=1, spill_hit=1, action=QUEUE)
    # the tree stays unchanged across spill-only commits
    reference.commit(0, 6, spill=[])
    assert reference.classify(key, 6) == Result(rule_id=77, hit=1, action=DROP)


def test_versions_change_at_the_commit_point():
    reference = model()
    reference.commit(2, 100, trees={0: [(Rule(rule_id=1), DROP)]})
    reference.commit(2, 200, trees={0: [(Rule(rule_id=2), PERMIT)]})
    key = Key(profile=2)
    assert reference.classify(key, 98).hit == 0
    assert reference.classify(key, 99).hit == 0
    assert reference.classify(key, 100).rule_id == 1
    assert reference.classify(key, 101).rule_id == 1
    assert reference.classify(key, 199).rule_id == 1
    assert reference.classify(key, 200).rule_id == 2
    assert reference.classify(key.replace(profile=1), 300).hit == 0
    with pytest.raises(ModelError):
        reference.commit(2, 150, trees={0: []})


def test_unchanged_and_empty_trees():
    reference = model()
    trees = {0: [(Rule(priority=5, rule_id=1), DROP)], 3: [(Rule(priority=9, rule_id=2), PERMIT)]}
    reference.commit(0, 0, trees=trees)
    reference.commit(0, 10, trees={0: [], 3: None})
    assert reference.classify(Key(), 10) == Result(rule_id=2, hit=1, action=PERMIT)


def test_default_action_is_staged_until_commit():
    reference = model()
    reference.stage_default_action(0, QUEUE)
    assert reference.classify(Key(), 10).action == RESET_ACTION
    reference.commit(0, 20)
    assert reference.classify(Key(), 19).action == RESET_ACTION
    assert reference.classify(Key(), 20) == Result(action=QUEUE)
    assert reference.classify(Key(profile=1), 20).action == RESET_ACTION
    reference.commit(0, 30, default_action=MIRROR)
    assert reference.classify(Key(), 30).action == MIRROR


def test_fail_action_timing():
    reference = model()
    reference.set_fail_action(FAIL, 40)
    assert reference.classify(Key(profile=5), 39).action == RESET_ACTION
    assert reference.classify(Key(profile=5), 40).action == FAIL


def test_ipv4_and_ipv6_key_forms():
    reference = model()
    value, length = ipv4_prefix(0xC0A80000, 16)
    rule = Rule(dst_value=value, dst_len=length, dst_port_lo=0, dst_port_hi=0, rule_id=4)
    reference.commit(0, 0, trees={0: [(rule, PERMIT)]})
    junk = 0xABCDEF << 40
    assert reference.classify(Key(dst_addr=junk | 0xC0A8FFFF, dst_port=0, ipv4=1, reserved=0x7FFF), 0).hit
    assert reference.classify(Key(dst_addr=0xFFFF_C0A80001, dst_port=0), 0).hit
    assert not reference.classify(Key(dst_addr=0xC0A80001, dst_port=0), 0).hit
    assert not reference.classify(Key(dst_addr=0xC0A90001, dst_port=0, ipv4=1), 0).hit
    assert not reference.classify(Key(dst_addr=0xC0A80001, dst_port=1, ipv4=1), 0).hit


def test_conflicting_ties_are_refused():
    reference = model()
    rule = Rule(priority=3, rule_id=3)
    with pytest.raises(ModelError):
        reference.commit(0, 0, trees={0: [(rule, DROP)], 1: [(rule, PERMIT)]})
    with pytest.raises(ModelError):
        reference.commit(0, 0, spill=[(rule, DROP), (rule, PERMIT)])
    reference.commit(0, 0, trees={0: [(rule, DROP)], 1: [(rule, DROP)]})


def test_bare_rules_take_actions_by_id():
    reference = model()
    reference.commit(0, 0, trees={0: [Rule(rule_id=8)]}, actions={8: QUEUE})
    assert reference.classify(Key(), 0).action == QUEUE
    with pytest.raises(ValueError):
        reference.commit(0, 1, trees={0: [Rule(rule_id=9)]})


def test_reset_clears_versions():
    reference = model()
    reference.commit(0, 0, trees={0: [(Rule(rule_id=1), DROP)]})
    reference.set_fail_action(FAIL, 0)
    reference.reset(50)
    # keys accepted before a reset never return, so the model refuses them
    with pytest.raises(ModelError):
        reference.classify(Key(), 49)
    assert reference.classify(Key(), 50) == Result(action=RESET_ACTION)
    assert reference.classify(Key(profile=9), 50).action == RESET_ACTION


def test_spill_bank_states():
    reference = model()
    bank = reference.spill_bank
    rule = host_rule(0x0A000009, 4, 40)
    assert bank.load(3, rule, QUEUE, owner=1, cycle=10, profiles=4) is True
    assert bank.load(3, rule, QUEUE, owner=4, cycle=10, profiles=4) is False
    key = Key(src_addr=0x0A000009, ipv4=1, profile=1)
    assert not reference.classify(key, 20).hit
    reference.commit(0, 20, spill_flag=True)
    assert not reference.classify(key, 21).hit
    reference.commit(1, 30, spill_flag=True)
    assert reference.classify(key, 30) == Result(rule_id=40, hit=1, spill_hit=1, action=QUEUE)
    assert bank.state(3, 31) == "ACTIVE"
    assert bank.load(3, rule, DROP, owner=1, cycle=31, profiles=4) is False
    bank.disarm(3)
    assert reference.classify(key, 35).hit
    reference.commit(1, 40, spill_flag=True)
    assert not reference.classify(key, 40).hit
    assert reference.classify(key, 39).hit
    assert bank.state(3, 40) == "DRAINING"
    assert bank.load(3, rule, DROP, owner=2, cycle=40 + LATENCY - 1, profiles=4) is None
    assert bank.state(3, 40 + LATENCY) == "FREE"
    assert bank.load(3, rule, DROP, owner=2, cycle=40 + LATENCY, profiles=4) is True


def test_statistics_saturate():
    from skmodel.refmodel import Statistics

    counters = Statistics()
    hit = Result(rule_id=5, hit=1)
    counters.count(hit, 100)
    counters.count(Result(rule_id=5), 100)
    assert counters.snapshot(5) == (1, 100, False, False)
    assert counters.snapshot(5) == (0, 0, False, False)
    counters.counters[6] = (Statistics.PACKET_MAX, Statistics.BYTE_MAX - 10, False, False)
    counters.count(Result(rule_id=6, hit=1), 11)
    assert counters.snapshot(6) == (Statistics.PACKET_MAX, Statistics.BYTE_MAX, True, True)


def test_statistics_preload():
    from skmodel.refmodel import Statistics

    counters = Statistics()
    counters.preload(7, Statistics.PACKET_MAX - 1, 1000)
    for _ in range(3):
        counters.count(Result(rule_id=7, hit=1), 64)
    assert counters.snapshot(7) == (Statistics.PACKET_MAX, 1192, True, False)
    with pytest.raises(ModelError):
        counters.preload(7, 0, Statistics.BYTE_MAX + 1)


def built_profile():
    geometry_ = geometry.Geometry(profiles=4, trees=4, leaf_size=8, rules=4096, spill=64)
    pairs = rulegen.generate("fw-small-2", catch_all=False)
    bounds = [geometry.even_bounds(geometry_, pipeline, 0, 2) for pipeline in range(4)]
    return geometry_, pairs, builder.build_profile(pairs, geometry_, bounds, [0, 0, 0, 0])


def test_uncorrectable_rows_on_the_path():
    geometry_, pairs, profile = built_profile()
    reference = RefModel(profiles=4, trees=4, leaf_size=8, rules=4096, spill=64)
    reference.set_fail_action(FAIL, 0)
    reference.commit(0, 0, trees=dict(enumerate(profile.trees)), spill=profile.spill)
    keys = rulegen.hit_keys(pairs, 300, "paths")
    results = [(key, reference.classify(key, 10)) for key in keys]
    tree_hits = [key for key, result in results if result.hit and not result.spill_hit]
    assert len(tree_hits) > 100
    key = tree_hits[0]
    reads, action_read = reference.path(key, 10)
    assert reads and action_read is not None
    memory_id, row = reads[-1]
    reference.mark_uncorrectable(memory_id, row, 20)
    assert reference.classify(key, 19).hit
    assert reference.classify(key, 20) == Result(tag=key.tag, err_uncorrectable=1, action=FAIL)
    unaffected = [other for other in tree_hits if not reference.reads(other, 20, memory_id, row)]
    assert unaffected
    for other in unaffected:
        assert not reference.classify(other, 20).err_uncorrectable
    reference.clear_uncorrectable(memory_id, row, 30)
    assert reference.classify(key, 30).hit

    # an action word error matters only to keys whose winner reads that word
    memory_id, row, word = action_read
    reference.mark_uncorrectable(memory_id, row, 40, word=word)
    assert reference.classify(key, 40).err_uncorrectable
    for other in tree_hits:
        other_action = reference.path(other, 40)[1]
        expected = other_action == action_read
        assert bool(reference.classify(other, 40).err_uncorrectable) == expected


def test_uncorrectable_row_of_another_pipeline_is_harmless():
    reference = model()
    reference.commit(0, 0, trees={0: [(Rule(rule_id=1), DROP)]})
    reference.mark_uncorrectable(0x10, 0, 0)
    assert reference.classify(Key(), 1).hit
    # a walk through a tree committed without its image cannot be predicted
    reference.mark_uncorrectable(0x00, 0, 0)
    with pytest.raises(ModelError):
        reference.classify(Key(), 1)


def test_marks_walk_only_their_own_pipeline():
    geometry_, pairs, profile = built_profile()
    reference = RefModel(profiles=4, trees=4, leaf_size=8, rules=4096, spill=64)
    reference.commit(0, 0, trees={0: profile.trees[0], 1: profile.trees[1].rules})
    key = rulegen.key_for_rule(profile.trees[0].rules[0][0], random.Random(2))
    reads = reference.path(key, 1, pipelines={0})[0]
    reference.mark_uncorrectable(*reads[0], 5)
    assert reference.classify(key, 5).err_uncorrectable
    assert reference.reads(key, 5, *reads[0])
    reference.mark_uncorrectable(0x40, 0, 6)
    with pytest.raises(ModelError):
        reference.classify(key, 6)


def test_search_agrees_with_rule_matches():
    rng = random.Random(3)
    pairs = rulegen.generate("mix-small-3", catch_all=False)
    reference = model(rules=2048)
    reference.commit(0, 0, trees={0: pairs[:150], 1: pairs[150:]})
    keys = rulegen.hit_keys(pairs, 800, "agree") + rulegen.boundary_keys(pairs, 400, "agree")
    keys += rulegen.random_keys(300, "agree")
    hits = 0
    for key in keys:
        winner = linear_winner(pairs, key)
        result = reference.classify(key, rng.randrange(10))
        if winner is None:
            assert not result.hit
        else:
            hits += 1
            assert (result.rule_id, result.hit) == (winner.rule_id, 1)
    assert hits > 800


def test_speed():
    pairs = rulegen.generate("acl-large-1", catch_all=False)
    reference = RefModel(profiles=4, trees=4, leaf_size=8, rules=4096)
    reference.commit(0, 0, trees={0: pairs[:500], 1: pairs[500:1000], 2: pairs[1000:1500], 3: pairs[1500:]})
    keys = rulegen.random_keys(5000, "speed") + rulegen.hit_keys(pairs, 5000, "speed")
    start = time.process_time()
    results = [reference.classify(key, 1) for key in keys]
    assert time.process_time() - start < 30
    assert sum(result.hit for result in results) >= 5000
