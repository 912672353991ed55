"""Reference model of the order-ID map: keyed hashes, placement and kick rules."""

NUM_TABLES = 3
NUM_WAYS = 3
BUCKET_BITS = 11
NUM_BUCKETS = 1 << BUCKET_BITS
KEY_BITS = 35
TAG_BITS = KEY_BITS - BUCKET_BITS
LEFT_BITS = 18
RIGHT_BITS = KEY_BITS - LEFT_BITS
STASH_SIZE = 8
HALF_ROUNDS = 6

# Per table and half-round: taps (a, b, c, d) and the round key
ROUND_TAPS = [
    [(9, 13, 8, 1), (16, 8, 11, 3), (3, 15, 11, 0),
     (10, 15, 1, 0), (7, 10, 2, 5), (10, 5, 2, 15)],
    [(11, 2, 9, 5), (2, 4, 14, 15), (8, 14, 16, 1),
     (14, 12, 0, 8), (14, 16, 5, 9), (14, 3, 7, 11)],
    [(5, 14, 3, 7), (9, 3, 7, 13), (1, 13, 11, 14),
     (0, 5, 3, 15), (7, 16, 12, 14), (6, 4, 14, 3)],
]
ROUND_KEYS = [
    [0x1c500, 0x1fc70, 0x27167, 0x111b4, 0x3791d, 0x06b29],
    [0x25c6e, 0x165b8, 0x00171, 0x1e8bf, 0x260ff, 0x1c5a5],
    [0x16edb, 0x178fb, 0x1ade3, 0x1af6c, 0x2495d, 0x0876e],
]

# Map statuses (map_status_e) and operations (map_op_e)
MAP_OK, MAP_MISS, MAP_DUP, MAP_FULL = range(4)
MAP_LOOKUP, MAP_INSERT, MAP_DELETE_KEY, MAP_DELETE_HANDLE, MAP_KICK = range(5)
STATUS_NAMES = ["OK", "MISS", "DUP", "FULL"]
OP_NAMES = ["LOOKUP", "INSERT", "DELETE_KEY", "DELETE_HANDLE", "KICK"]


def _rotate(value, amount, bits):
    """Bit i of the result is bit (i + amount) mod bits of value."""
    amount %= bits
    return ((value >> amount) | (value << (bits - amount))) & ((1 << bits) - 1)


def _mix(value, in_bits, out_bits, taps, round_key):
    a, b, c, d = taps
    mixed = ((_rotate(value, a, in_bits) & _rotate(value, b, in_bits))
             ^ _rotate(value, c, in_bits) ^ _rotate(value, d, in_bits))
    if out_bits > in_bits:
        # Output bit in_bits wraps round to input index 0 again
        mixed |= (mixed & 1) << in_bits
    else:
        mixed &= (1 << out_bits) - 1
    return mixed ^ round_key


def _half_round(table, rnd, left, right):
    taps = ROUND_TAPS[table][rnd]
    key = ROUND_KEYS[table][rnd]
    if rnd % 2 == 0:
        left ^= _mix(right, RIGHT_BITS, LEFT_BITS, taps, key)
    else:
        right ^= _mix(left, LEFT_BITS, RIGHT_BITS, taps, key)
    return left, right


def key_hash(table, key):
    left, right = key >> RIGHT_BITS, key & ((1 << RIGHT_BITS) - 1)
    for rnd in range(HALF_ROUNDS):
        left, right = _half_round(table, rnd, left, right)
    return (left << RIGHT_BITS) | right


def key_unhash(table, value):
    left, right = value >> RIGHT_BITS, value & ((1 << RIGHT_BITS) - 1)
    for rnd in reversed(range(HALF_ROUNDS)):
        left, right = _half_round(table, rnd, left, right)
    return (left << RIGHT_BITS) | right


def bucket_of(table, key):
    return key_hash(table, key) >> TAG_BITS


def tag_of(table, key):
    return key_hash(table, key) & ((1 << TAG_BITS) - 1)


def make_key(session, clordid):
    return (session << 32) | clordid


def key_in_bucket(table, bucket, tag):
    """The key that lands in the given bucket of a table with the given tag."""
    return key_unhash(table, (bucket << TAG_BITS) | tag)


class MapModel:
    """Cuckoo map as the specification states it, one request at a time."""

    def __init__(self, kick_steps=2):
        self.kick_steps = kick_steps
        self.tables = [[[None] * NUM_WAYS for _ in range(NUM_BUCKETS)]
                       for _ in range(NUM_TABLES)]
        self.stash = [None] * STASH_SIZE  # (key, handle, age)
        self.position = {}
        self.where = {}  # key -> ('table', t, b, w) or ('stash', i)
        self.age = 0
        self.victim = 0
        self.moved = set()
        self.evictions = 0
        self.placements = 0

    # Helpers
    def _buckets(self, key):
        return [bucket_of(t, key) for t in range(NUM_TABLES)]

    def _put_table(self, key, handle, t, b, w):
        self.tables[t][b][w] = (key, handle)
        self.where[key] = ("table", t, b, w)
        self.position[handle] = ("table", t, b, w)

    def _put_stash(self, key, handle, index):
        self.stash[index] = (key, handle, self.age)
        self.age += 1
        self.where[key] = ("stash", index)
        self.position[handle] = ("stash", index)

    def _first_empty(self, key):
        buckets = self._buckets(key)
        for t in range(NUM_TABLES):
            for w in range(NUM_WAYS):
                if self.tables[t][buckets[t]][w] is None:
                    return t, buckets[t], w
        return None

    def _remove(self, key):
        place = self.where.pop(key)
        if place[0] == "table":
            _, t, b, w = place
            handle = self.tables[t][b][w][1]
            self.tables[t][b][w] = None
        else:
            handle = self.stash[place[1]][1]
            self.stash[place[1]] = None
        return handle

    def stash_count(self):
        return sum(entry is not None for entry in self.stash)

    def live(self):
        return len(self.where)

    def handle_of(self, key):
        place = self.where.get(key)
        if place is None:
            return None
        if place[0] == "table":
            _, t, b, w = place
            return self.tables[t][b][w][1]
        return self.stash[place[1]][1]

    def _oldest(self):
        best = None
        for index, entry in enumerate(self.stash):
            if entry is not None and (best is None or entry[2] < self.stash[best][2]):
                best = index
        return best

    # Requests, each returning (status, handle)
    def lookup(self, key):
        handle = self.handle_of(key)
        return (MAP_MISS, 0) if handle is None else (MAP_OK, handle)

    def insert(self, key, handle):
        existing = self.handle_of(key)
        if existing is not None:
            return MAP_DUP, existing
        slot = self._first_empty(key)
        if slot is not None:
            self._put_table(key, handle, *slot)
            return MAP_OK, handle
        for index in range(STASH_SIZE):
            if self.stash[index] is None:
                self._put_stash(key, handle, index)
                return MAP_OK, handle
        return MAP_FULL, handle

    def delete_key(self, key):
        if key not in self.where:
            return MAP_MISS, 0
        return MAP_OK, self._remove(key)

    def delete_handle(self, handle):
        place = self.position[handle]
        if place[0] == "table":
            _, t, b, w = place
            key = self.tables[t][b][w][0]
        else:
            key = self.stash[place[1]][0]
        assert self.handle_of(key) == handle, "position names another entry"
        self._remove(key)
        return MAP_OK, handle

    def kick(self):
        for _ in range(self.kick_steps):
            index = self._oldest()
            if index is None:
                break
            key, handle, _ = self.stash[index]
            slot = self._first_empty(key)
            if slot is not None:
                self.stash[index] = None
                self._put_table(key, handle, *slot)
                self.placements += 1
            else:
                t, w = divmod(self.victim, NUM_WAYS)
                self.victim = (self.victim + 1) % (NUM_TABLES * NUM_WAYS)
                b = bucket_of(t, key)
                victim_key, victim_handle = self.tables[t][b][w]
                self._put_table(key, handle, t, b, w)
                self._put_stash(victim_key, victim_handle, index)
                self.evictions += 1
                self.moved.add(victim_handle)
            self.moved.add(handle)
        return MAP_OK, 0

    def request(self, op, key, handle):
        if op == MAP_LOOKUP:
            return self.lookup(key)
        if op == MAP_INSERT:
            return self.insert(key, handle)
        if op == MAP_DELETE_KEY:
            return self.delete_key(key)
        if op == MAP_DELETE_HANDLE:
            return self.delete_handle(handle)
        return self.kick()
