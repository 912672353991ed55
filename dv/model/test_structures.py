import random

from .checks import check_journal
from .codes import Ev, Msg, Oc, Rsn, Rtype, Side
from .structures import (DIR_WAYS, MAP_WAYS, FreeList, LevelDirectory, LevelPool, OrderMap, dir_hash, level_key,
                         map_hash, map_key)
from .test_model import Driver, self_check

BUY, SELL = Side.BUY, Side.SELL


def test_map_hash_of_the_specification_example():
    key = map_key(3, 0x1234)
    assert [map_hash(table, key) for table in range(3)] == [(1467, 0x6E7E09), (1867, 0xDB8E1E), (1278, 0xC318EA)]


def test_map_hash_is_a_bijection_on_a_sample():
    rng = random.Random(1)
    keys = {rng.randrange(1 << 35) for _ in range(3000)}
    for table in range(3):
        assert len({map_hash(table, key) for key in keys}) == len(keys)


def test_directory_hash_is_a_bijection():
    for table in range(2):
        assert len({dir_hash(table, key) for key in range(1 << 16)}) == 1 << 16
    assert level_key(3, SELL, -1) == 3 * 1024 + 512 + 511


def fill_buckets(table_map, key, tables=(0, 1, 2)):
    filler = iter(range(1 << 40, 1 << 41))
    for table in tables:
        bucket = table_map.buckets(key)[table]
        for way in range(MAP_WAYS):
            table_map.put(next(filler), table, bucket, way)


def test_map_first_empty_way_then_stash_then_full():
    order_map = OrderMap()
    key = map_key(3, 0x1234)
    fill_buckets(order_map, key, tables=(0,))
    order_map.ways[1][1867][0] = None
    assert order_map.insert(key) and order_map.where[key] == ("way", 1, 1867, 0)
    order_map.remove(key)
    fill_buckets(order_map, key)
    order_map.push_stash(1, 0)
    assert order_map.insert(key) and order_map.where[key] == ("stash", 1)
    other = OrderMap()
    fill_buckets(other, key)
    for entry in range(8):
        other.push_stash(100 + entry, entry)
    assert not other.can_insert(key) and not other.insert(key)


def test_map_relocation_steps_and_kick_counter():
    order_map = OrderMap()
    key = map_key(3, 0x1234)
    fill_buckets(order_map, key)
    assert order_map.insert(key) and order_map.where[key] == ("stash", 0)
    later = map_key(5, 77)
    fill_buckets(order_map, later)
    assert order_map.insert(later) and order_map.where[later] == ("stash", 1)

    # First step: the oldest entry evicts table 0 way 0, and the victim becomes the newest stash entry
    victim = order_map.ways[0][1467][0]
    order_map.relocate(1)
    assert order_map.where[key] == ("way", 0, 1467, 0)
    assert order_map.where[victim] == ("stash", 0) and order_map.kick == 1

    # Second step works on the older of the two stash entries, which is now the other key
    table, way = divmod(1, MAP_WAYS)
    second = order_map.ways[table][order_map.buckets(later)[table]][way]
    order_map.relocate(1)
    assert order_map.where[later] == ("way", 0, order_map.buckets(later)[0], 1)
    assert order_map.where[second] == ("stash", 1) and order_map.kick == 2

    # An entry with an empty way moves there without an eviction
    order_map.remove(second)
    empty = OrderMap()
    empty.push_stash(key, 4)
    empty.relocate(2)
    assert empty.where[key] == ("way", 0, 1467, 0) and empty.kick == 0


def test_map_kick_counter_wraps_after_eight():
    order_map = OrderMap()
    key = map_key(3, 0x1234)
    fill_buckets(order_map, key)
    order_map.kick = 8
    order_map.push_stash(key, 0)
    order_map.relocate(1)
    assert order_map.where[key] == ("way", 2, 1278, 2) and order_map.kick == 0


def keys_in_bucket(table, bucket, count, exclude=()):
    found = [k for k in range(1 << 16) if dir_hash(table, k)[0] == bucket and k not in exclude]
    return found[:count]


def test_directory_less_loaded_bucket():
    directory = LevelDirectory()
    key = level_key(1, BUY, 100)
    assert directory.insert(key) and directory.where[key] == ("way", 0, 0)
    b0 = dir_hash(0, key)[0]
    directory.remove(key)
    for way, filler in enumerate(keys_in_bucket(0, b0, 1, (key,))):
        directory.put(filler, 0, way)
    assert directory.insert(key) and directory.where[key] == ("way", 1, 0)


def test_directory_kicks_and_stash():
    directory = LevelDirectory()
    key = level_key(1, BUY, 100)
    b0, b1 = dir_hash(0, key)[0], dir_hash(1, key)[0]
    first = keys_in_bucket(0, b0, DIR_WAYS, (key,))
    second = keys_in_bucket(1, b1, DIR_WAYS, (key,) + tuple(first))
    for way, filler in enumerate(first):
        directory.put(filler, 0, way)
    for way, filler in enumerate(second):
        directory.put(filler, 1, way)

    # The victim of way 0 finds room in its table-1 bucket
    assert directory.insert(key)
    assert directory.where[key] == ("way", 0, 0) and directory.kick == 1
    victim = first[0]
    assert directory.where[victim][:2] == ("way", 1)

    # A homeless entry after two kicks lands in the stash
    directory = LevelDirectory()
    for way, filler in enumerate(first):
        directory.put(filler, 0, way)
    for way, filler in enumerate(second):
        directory.put(filler, 1, way)
    victim_bucket = dir_hash(1, first[0])[0]
    crowd = keys_in_bucket(1, victim_bucket, DIR_WAYS, (key,) + tuple(first) + tuple(second))
    for way, filler in enumerate(crowd):
        directory.ways[1][victim_bucket][way] = filler
        directory.where[filler] = ("way", 1, way)
    second_victim = directory.ways[1][victim_bucket][1]
    back_bucket = dir_hash(0, second_victim)[0]
    for way in range(DIR_WAYS):
        if directory.ways[0][back_bucket][way] is None:
            directory.ways[0][back_bucket][way] = 1 << 20 | way
    assert directory.insert(key)
    assert directory.where[first[0]] == ("way", 1, 1) and directory.where[second_victim] == ("stash", 0)
    assert directory.kick == 2

    # Removing a level refills its way from the stash entry of the same bucket
    directory.remove(first[0])
    assert directory.where[second_victim] == ("way", 1, 1) and directory.stash[0] is None


def test_directory_full():
    directory = LevelDirectory()
    key = level_key(2, SELL, 7)
    b0, b1 = dir_hash(0, key)[0], dir_hash(1, key)[0]
    for way in range(DIR_WAYS):
        directory.ways[0][b0][way] = 1 << 20 | way
        directory.ways[1][b1][way] = 1 << 21 | way
    directory.stash = list(range(1 << 22, (1 << 22) + 8))
    assert not directory.can_insert(key) and not directory.insert(key)


def test_level_pool_and_free_list_orders():
    pool = LevelPool(size=3)
    assert [pool.alloc() for _ in range(3)] == [0, 1, 2] and pool.alloc() is None
    pool.free(1)
    pool.free(0)
    assert pool.alloc() == 1
    handles = FreeList(size=4)
    assert handles.peek(2) == [0, 1]
    for _ in range(3):
        handles.alloc()
    handles.free(1)
    assert handles.peek(2) == [3, 1] and handles.peek(3) is None


def test_level_full_from_the_pool():
    d = Driver(level_capacity=2)
    d.up(0)
    d.open(1)
    d.new(0, BUY, 100, 1, 1)
    d.new(0, BUY, 99, 1, 2)
    outcomes = d.new(0, BUY, 100, 1, 3)
    assert outcomes[-1].kind == Oc.LEVEL
    outcomes = d.new(0, BUY, 98, 4, 4)
    assert (outcomes[-1].reason, outcomes[-1].quantity, outcomes[1].handle) == (Rsn.LEVEL_FULL, 4, 3)
    d.send(0, msg_type=Msg.CANCEL, instrument=1, orig_or_display=2, clordid=5)
    assert d.new(0, BUY, 98, 4, 6)[-1].kind == Oc.LEVEL
    self_check(d.model)


def test_full_reasons_in_order():
    d = Driver(level_capacity=1)
    d.up(0, 1)
    d.open(1)
    d.new(0, BUY, 100, 0xFFFFFFFF, 1)
    book = d.model.book
    book.order_map.can_insert = lambda key: False
    assert d.new(1, BUY, 100, 1, 1)[-1].reason == Rsn.MAP_FULL
    del book.order_map.can_insert
    assert d.new(1, BUY, 99, 1, 2)[-1].reason == Rsn.LEVEL_FULL
    assert d.new(1, BUY, 100, 1, 3)[-1].reason == Rsn.LEVEL_TOTAL
    self_check(d.model)


def test_rest_refusal_after_a_fill_keeps_its_record():
    """A limit day buy that fills once and whose remainder finds no room in the order-ID map: the trade record
    carries no reason, and the MAP_FULL cancel has a record of its own."""
    d = Driver()
    d.up(0, 1)
    d.open(1)
    d.new(1, SELL, 100, 1, 1)
    d.model.book.order_map.can_insert = lambda key: False
    start = len(d.model.journal)
    outcomes = d.new(0, BUY, 101, 3, 2)
    assert [(o.kind, o.reason) for o in outcomes[1:]] == [
        (Oc.ACCEPTED, Rsn.NONE), (Oc.FILL, Rsn.NONE), (Oc.CANCELLED, Rsn.MAP_FULL)], outcomes
    records = [r.report for r in d.model.journal[start:]]
    assert [(r.rtype, r.reason, r.leaves) for r in records] == [
        (Rtype.JNL_INPUT_MSG, Rsn.NONE, 0), (Rtype.ACCEPTED, Rsn.NONE, 3), (Rtype.JNL_TRADE, Rsn.NONE, 2),
        (Rtype.CANCELLED, Rsn.MAP_FULL, 0)], records
    assert check_journal(list(d.model.journal)) == []


def test_relocation_runs_once_per_book_request():
    d = Driver()
    d.up(0)
    d.open(1)
    book = d.model.book
    calls = []
    relocate = book.order_map.relocate
    book.order_map.relocate = lambda steps=2: calls.append(steps) or relocate(steps)
    d.new(0, BUY, 100, 1, 1)
    d.send(0, seq=9, msg_type=Msg.NEW_ORDER, instrument=1, price=100, quantity=1, clordid=2)
    d.event(Ev.TICK)
    d.send(0, seq=2, msg_type=Msg.CANCEL, instrument=1, orig_or_display=1, clordid=3)
    assert calls == [2, 2, 2]


def crowd_map(order_map, key):
    fill_buckets(order_map, key)
    for entry in range(8):
        order_map.push_stash((1 << 41) + entry, entry)


def test_map_full_through_the_book():
    d = Driver()
    d.up(0, 1)
    d.open(1)
    crowd_map(d.model.book.order_map, map_key(0, 0x1234))
    outcomes = d.new(0, BUY, 100, 4, 0x1234)
    assert (outcomes[1].handle, outcomes[-1].reason, outcomes[-1].quantity) == (0, Rsn.MAP_FULL, 4)
    assert d.new(0, BUY, 100, 4, 0x1235)[-1].kind == Oc.LEVEL
    self_check(d.model)


def test_map_stash_entry_relocates_on_later_requests():
    d = Driver()
    d.up(0, 1)
    d.open(1)
    order_map = d.model.book.order_map
    key = map_key(0, 0x1234)
    fill_buckets(order_map, key)
    victim = order_map.ways[0][order_map.buckets(key)[0]][0]
    d.new(0, BUY, 100, 4, 0x1234)

    # The order's own request moves it out of the stash by evicting table 0 way 0, and the
    # second step finds the victim an empty way elsewhere
    assert order_map.where[key] == ("way", 0, order_map.buckets(key)[0], 0) and order_map.kick == 1
    assert order_map.where[victim][0] == "way" and order_map.stash == [None] * 8
    d.send(0, msg_type=Msg.MASS_CANCEL)
    assert order_map.kick == 1 and key not in order_map
    self_check(d.model)


def test_replace_keeping_place_without_map_room():
    d = Driver()
    d.up(0, 1)
    d.open(1)
    d.new(0, BUY, 100, 4, 1)
    d.new(1, BUY, 100, 2, 1)
    crowd_map(d.model.book.order_map, map_key(0, 0x1234))
    outcomes = d.send(0, msg_type=Msg.REPLACE, instrument=1, side=BUY, orig_or_display=1, clordid=0x1234,
                      price=100, quantity=3)
    assert [(o.kind, o.reason, o.clordid, o.quantity, o.md_qty) for o in outcomes[1:]] == [
        (Oc.REPLACED, 0, 0x1234, 3, 0), (Oc.CANCELLED, Rsn.MAP_FULL, 0x1234, 3, 2)]
    self_check(d.model)
