"""Book structures whose fill level decides the full paths: handles, order-ID map, level directory and pool."""

from collections import deque

from .codes import NUM_ORDERS

MAP_TAPS = (
    ((9, 13, 8, 1, 0x1C500), (16, 8, 11, 3, 0x1FC70), (3, 15, 11, 0, 0x27167),
     (10, 15, 1, 0, 0x111B4), (7, 10, 2, 5, 0x3791D), (10, 5, 2, 15, 0x06B29)),
    ((11, 2, 9, 5, 0x25C6E), (2, 4, 14, 15, 0x165B8), (8, 14, 16, 1, 0x00171),
     (14, 12, 0, 8, 0x1E8BF), (14, 16, 5, 9, 0x260FF), (14, 3, 7, 11, 0x1C5A5)),
    ((5, 14, 3, 7, 0x16EDB), (9, 3, 7, 13, 0x178FB), (1, 13, 11, 14, 0x1ADE3),
     (0, 5, 3, 15, 0x1AF6C), (7, 16, 12, 14, 0x2495D), (6, 4, 14, 3, 0x0876E)),
)
MAP_TABLES = 3
MAP_BUCKETS = 2048
MAP_WAYS = 3
MAP_STASH = 8

DIR_STEPS = ((("L", 8), ("R", 13), ("L", 8), ("R", 8)),
             (("L", 11), ("R", 7), ("L", 13), ("R", 4)))
DIR_BUCKETS = 1024
DIR_WAYS = 4
DIR_STASH = 8

NUM_LEVELS = 4096


class FreeList:
    """Handles 0, 1, 2, ... first, then freed handles in the order they were freed."""

    def __init__(self, size=NUM_ORDERS):
        self.size = size
        self.bump = 0
        self.freed = deque()

    def peek(self, count=1):
        handles = list(range(self.bump, min(self.size, self.bump + count)))
        handles += list(self.freed)[:count - len(handles)]
        return handles if len(handles) == count else None

    def head(self):
        handles = self.peek()
        return handles[0] if handles else None

    def alloc(self):
        handle = self.head()
        if handle is None:
            raise AssertionError("allocation from an empty free list")
        if self.bump < self.size:
            self.bump += 1
        else:
            self.freed.popleft()
        return handle

    def free(self, handle):
        self.freed.append(handle)

    def in_use(self):
        return self.bump - len(self.freed)


def _mix(value, n, m, a, b, c, d, key):
    result = 0
    for i in range(m):
        bit = ((value >> ((i + a) % n)) & (value >> ((i + b) % n)) & 1) ^ ((value >> ((i + c) % n)) & 1) \
            ^ ((value >> ((i + d) % n)) & 1) ^ ((key >> i) & 1)
        result |= bit << i
    return result


def map_hash(table, key):
    """Feistel bijection of the 35-bit map key, returned as (bucket, tag)."""
    left = (key >> 17) & 0x3FFFF
    right = key & 0x1FFFF
    for number, (a, b, c, d, constant) in enumerate(MAP_TAPS[table]):
        if number % 2 == 0:
            left ^= _mix(right, 17, 18, a, b, c, d, constant)
        else:
            right ^= _mix(left, 18, 17, a, b, c, d, constant)
    value = (left << 17) | right
    return value >> 24, value & 0xFFFFFF


def map_key(session, clordid):
    return (session << 32) | clordid


class OrderMap:
    """Three-table cuckoo map with a stash, relocated two steps per book request."""

    def __init__(self):
        self.ways = [[[None] * MAP_WAYS for _ in range(MAP_BUCKETS)] for _ in range(MAP_TABLES)]
        self.stash = [None] * MAP_STASH  # (age, key)
        self.age = 0
        self.kick = 0
        self.where = {}  # key -> ("way", table, bucket, way) or ("stash", entry)
        self._hashes = {}

    def buckets(self, key):
        hashes = self._hashes.get(key)
        if hashes is None:
            hashes = self._hashes[key] = tuple(map_hash(t, key)[0] for t in range(MAP_TABLES))
        return hashes

    def __contains__(self, key):
        return key in self.where

    def __len__(self):
        return len(self.where)

    def first_empty(self, key):
        for table, bucket in enumerate(self.buckets(key)):
            for way in range(MAP_WAYS):
                if self.ways[table][bucket][way] is None:
                    return table, bucket, way
        return None

    def can_insert(self, key):
        return self.first_empty(key) is not None or None in self.stash

    def insert(self, key):
        """Places the key and returns True, or returns False when the map is full."""
        place = self.first_empty(key)
        if place is not None:
            self.put(key, *place)
            return True
        if None not in self.stash:
            return False
        self.push_stash(key, self.stash.index(None))
        return True

    def put(self, key, table, bucket, way):
        self.ways[table][bucket][way] = key
        self.where[key] = ("way", table, bucket, way)

    def push_stash(self, key, entry):
        self.age += 1
        self.stash[entry] = (self.age, key)
        self.where[key] = ("stash", entry)

    def remove(self, key):
        place = self.where.pop(key)
        if place[0] == "way":
            _, table, bucket, way = place
            self.ways[table][bucket][way] = None
        else:
            self.stash[place[1]] = None

    def relocate(self, steps=2):
        for _ in range(steps):
            held = [(entry[0], index) for index, entry in enumerate(self.stash) if entry is not None]
            if not held:
                return
            _, index = min(held)
            key = self.stash[index][1]
            place = self.first_empty(key)
            if place is not None:
                self.stash[index] = None
                self.put(key, *place)
                continue
            table, way = divmod(self.kick, MAP_WAYS)
            bucket = self.buckets(key)[table]
            victim = self.ways[table][bucket][way]
            self.put(key, table, bucket, way)
            self.push_stash(victim, index)
            self.kick = (self.kick + 1) % (MAP_TABLES * MAP_WAYS)


def dir_hash(table, key):
    """Xor-shift bijection of the 16-bit level key, returned as (bucket, tag)."""
    value = key
    for kind, amount in DIR_STEPS[table]:
        if kind == "L":
            value = (value ^ (value << amount)) & 0xFFFF
        else:
            value ^= value >> amount
    return value & 0x3FF, value >> 10


def level_key(instrument, side, price):
    return instrument * 1024 + side * 512 + (price % 512)


class LevelDirectory:
    """Two-table cuckoo directory of level keys with kicks, a stash and refill on removal."""

    def __init__(self):
        self.ways = [[[None] * DIR_WAYS for _ in range(DIR_BUCKETS)] for _ in range(2)]
        self.stash = [None] * DIR_STASH
        self.kick = 0
        self.where = {}

    def __contains__(self, key):
        return key in self.where

    def __len__(self):
        return len(self.where)

    def bucket(self, table, key):
        return dir_hash(table, key)[0]

    def load(self, table, key):
        return sum(entry is not None for entry in self.ways[table][self.bucket(table, key)])

    def lowest_empty(self, table, key):
        row = self.ways[table][self.bucket(table, key)]
        return row.index(None) if None in row else None

    def put(self, key, table, way):
        self.ways[table][self.bucket(table, key)][way] = key
        self.where[key] = ("way", table, way)

    def can_insert(self, key):
        return self.load(0, key) < DIR_WAYS or self.load(1, key) < DIR_WAYS or None in self.stash

    def insert(self, key):
        """Places the key and returns True, or returns False when the directory is full."""
        loads = [self.load(0, key), self.load(1, key)]
        if min(loads) < DIR_WAYS:
            table = 0 if loads[0] <= loads[1] else 1
            self.put(key, table, self.lowest_empty(table, key))
            return True
        if None not in self.stash:
            return False

        # Each kick step evicts one entry, which then tries its other table for an empty way
        homeless, table = key, 0
        for _ in range(2):
            way = self.kick
            victim = self.ways[table][self.bucket(table, homeless)][way]
            self.put(homeless, table, way)
            self.kick = (self.kick + 1) % DIR_WAYS
            homeless, table = victim, 1 - table
            empty = self.lowest_empty(table, homeless)
            if empty is not None:
                self.put(homeless, table, empty)
                return True
        entry = self.stash.index(None)
        self.stash[entry] = homeless
        self.where[homeless] = ("stash", entry)
        return True

    def remove(self, key):
        place = self.where.pop(key)
        if place[0] == "stash":
            self.stash[place[1]] = None
            return
        _, table, way = place
        bucket = self.bucket(table, key)
        self.ways[table][bucket][way] = None
        for entry, stashed in enumerate(self.stash):
            if stashed is not None and self.bucket(table, stashed) == bucket:
                self.stash[entry] = None
                self.put(stashed, table, way)
                return


class LevelPool:
    """Level ids 0 upwards, then freed ids in the order they were freed."""

    def __init__(self, size=NUM_LEVELS):
        self.ids = FreeList(size)

    def alloc(self):
        return self.ids.alloc() if self.ids.head() is not None else None

    def free(self, level_id):
        self.ids.free(level_id)
