"""Reference model of ame_level_index: leaf bitmaps, directory, level pool, top of book."""

from collections import deque

NUM_INSTR = 64
NUM_LEVELS = 4096
WINDOW = 512
WORDS = 8
BUCKETS = 1024
WAYS = 4
STASH = 8
MASK16 = 0xFFFF

OP_FIND, OP_CREATE, OP_REMOVE, OP_READ, OP_WRITE, OP_RECENTER = range(6)
OP_NAMES = ["FIND", "CREATE", "REMOVE", "READ", "WRITE", "RECENTER"]
BUY, SELL = 0, 1

# Each hash is a chain of (direction, amount) steps x ^= x << a or x ^= x >> a on 16 bits
HASH_STEPS = (
    (("l", 8), ("r", 13), ("l", 8), ("r", 8)),
    (("l", 11), ("r", 7), ("l", 13), ("r", 4)),
)


def key_of(instrument, side, slot):
    return (instrument << 10) | (side << 9) | slot


def split_key(key):
    return key >> 10, (key >> 9) & 1, key & 511


def dir_hash(table, key):
    x = key
    for direction, amount in HASH_STEPS[table]:
        x ^= ((x << amount) & MASK16) if direction == "l" else (x >> amount)
    return x


def _build_inverse():
    inverse = [[0] * 65536, [0] * 65536]
    for table in range(2):
        for key in range(65536):
            inverse[table][dir_hash(table, key)] = key
    return inverse


_INVERSE = _build_inverse()


def dir_key(table, hash_value):
    return _INVERSE[table][hash_value]


def bucket_of(hash_value):
    return hash_value & (BUCKETS - 1)


def tag_of(hash_value):
    return hash_value >> 10


class Directory:
    """Two tables of 1,024 buckets by 4 ways, kicks and an eight-entry stash."""

    def __init__(self, kick_steps=2):
        self.kick_steps = kick_steps
        self.tables = [[[None] * WAYS for _ in range(BUCKETS)] for _ in range(2)]
        self.stash = [None] * STASH  # (key, level)
        self.kick_way = 0
        self.kicks = 0
        self.stashed = 0

    def find(self, key):
        for table in range(2):
            h = dir_hash(table, key)
            for entry in self.tables[table][bucket_of(h)]:
                if entry is not None and entry[0] == tag_of(h):
                    return entry[1]
        for entry in self.stash:
            if entry is not None and entry[0] == key:
                return entry[1]
        return None

    def stash_count(self):
        return sum(e is not None for e in self.stash)

    def can_insert(self, key):
        loads = [sum(e is not None for e in self._bucket(t, key)) for t in range(2)]
        return min(loads) < WAYS or self.stash_count() < STASH

    def _bucket(self, table, key):
        return self.tables[table][bucket_of(dir_hash(table, key))]

    def insert(self, key, level):
        buckets = [self._bucket(0, key), self._bucket(1, key)]
        loads = [sum(e is not None for e in b) for b in buckets]
        if min(loads) < WAYS:
            table = 1 if loads[1] < loads[0] else 0
            way = buckets[table].index(None)
            buckets[table][way] = (tag_of(dir_hash(table, key)), level)
            return True
        if self.stash_count() == STASH:
            return False
        self.kicks += 1
        table, bucket, home_key, home_level = 0, buckets[0], key, level
        for _ in range(self.kick_steps):
            victim = bucket[self.kick_way]
            bucket[self.kick_way] = (tag_of(dir_hash(table, home_key)), home_level)
            self.kick_way = (self.kick_way + 1) % WAYS
            home_key = dir_key(table, (victim[0] << 10) | bucket_of(dir_hash(table, home_key)))
            home_level = victim[1]
            table = 1 - table
            bucket = self._bucket(table, home_key)
            if None in bucket:
                bucket[bucket.index(None)] = (tag_of(dir_hash(table, home_key)), home_level)
                return True
        self.stash[self.stash.index(None)] = (home_key, home_level)
        self.stashed += 1
        return True

    def remove(self, key):
        for table in range(2):
            h = dir_hash(table, key)
            bucket = self.tables[table][bucket_of(h)]
            for way, entry in enumerate(bucket):
                if entry is not None and entry[0] == tag_of(h):
                    bucket[way] = self._drain(table, bucket_of(h))
                    return True
        for index, entry in enumerate(self.stash):
            if entry is not None and entry[0] == key:
                self.stash[index] = None
                return True
        return False

    def _drain(self, table, bucket):
        for index, entry in enumerate(self.stash):
            if entry is not None and bucket_of(dir_hash(table, entry[0])) == bucket:
                self.stash[index] = None
                return (tag_of(dir_hash(table, entry[0])), entry[1])
        return None


class Pool:
    """Bump pointer first, then a FIFO of freed ids."""

    def __init__(self):
        self.bump = 0
        self.fifo = deque()
        self.records = {}

    def available(self):
        return self.bump < NUM_LEVELS or bool(self.fifo)

    def next_level(self):
        return self.bump if self.bump < NUM_LEVELS else self.fifo[0]

    def alloc(self):
        if self.bump < NUM_LEVELS:
            self.bump += 1
            return self.bump - 1
        return self.fifo.popleft()

    def free(self, level):
        self.fifo.append(level)

    def in_use(self):
        return self.bump - len(self.fifo)


def rec_pack(key, total, display, tail, head):
    return (key << 92) | (total << 60) | (display << 28) | (tail << 14) | head


def rec_key(rec):
    return rec >> 92


def rec_with_key(rec, key):
    return (rec & ((1 << 92) - 1)) | (key << 92)


def block_of(base):
    return base >> 6  # floor, also for negative bases


class LevelIndex:
    """Answers and top of book after each request, in request order."""

    def __init__(self, kick_steps=2):
        self.dir = Directory(kick_steps)
        self.pool = Pool()
        self.slots = {}  # (instrument, side) -> set of slots
        self.levels = {}  # key -> level
        self.start = [0] * NUM_INSTR

    def next_after(self, instrument, side, slot):
        """Best slot strictly worse than slot on the pair, or None."""
        here = self.offset(instrument, slot)
        if side == BUY:
            worse = [s for s in self.pair_slots(instrument, side) if self.offset(instrument, s) < here]
            return max(worse, key=lambda s: self.offset(instrument, s)) if worse else None
        worse = [s for s in self.pair_slots(instrument, side) if self.offset(instrument, s) > here]
        return min(worse, key=lambda s: self.offset(instrument, s)) if worse else None

    def pair_slots(self, instrument, side):
        return self.slots.setdefault((instrument, side), set())

    def offset(self, instrument, slot):
        return (slot - self.start[instrument] * 64) % WINDOW

    def top(self, instrument, side):
        """Top-of-book cache of a side: valid and best slot."""
        slots = self.pair_slots(instrument, side)
        if not slots:
            return (0, 0)
        if side == BUY:
            best = max(slots, key=lambda s: self.offset(instrument, s))
        else:
            best = min(slots, key=lambda s: self.offset(instrument, s))
        return (1, best)

    def word_nonzero(self, instrument, side, word):
        return any(s >> 6 == word for s in self.pair_slots(instrument, side))

    def recenter_allowed(self, instrument, old_base, new_base):
        old_block, new_block = block_of(old_base), block_of(new_base)
        for k in range(WORDS):
            block = old_block + k
            if new_block <= block < new_block + WORDS:
                continue
            word = block % WORDS
            if self.word_nonzero(instrument, BUY, word) or self.word_nonzero(instrument, SELL, word):
                return False
        return True

    def apply(self, op, key=0, level=0, rec=0, new_base=0, old_base=0):
        """Returns the response as (ok, full, level, rec); None marks don't-care fields."""
        instrument, side, slot = split_key(key)
        if op == OP_FIND:
            found = self.dir.find(key)
            return (1, 0, found, None) if found is not None else (0, 0, None, None)
        if op == OP_CREATE:
            assert key not in self.levels
            if not self.pool.available() or not self.dir.can_insert(key):
                return (0, 1, None, None)
            new_level = self.pool.alloc()
            assert self.dir.insert(key, new_level)
            self.pool.records[new_level] = rec_with_key(rec, key)
            self.pair_slots(instrument, side).add(slot)
            self.levels[key] = new_level
            return (1, 0, new_level, None)
        if op == OP_REMOVE:
            assert self.levels.get(key) == level
            assert self.dir.remove(key)
            self.pair_slots(instrument, side).discard(slot)
            del self.levels[key]
            self.pool.free(level)
            self.pool.records.pop(level, None)
            return (1, 0, None, None)
        if op == OP_READ:
            return (None, None, None, self.pool.records[level])
        if op == OP_WRITE:
            self.pool.records[level] = rec
            return (1, 0, None, None)
        if op == OP_RECENTER:
            allowed = self.recenter_allowed(instrument, old_base, new_base)
            if allowed:
                self.start[instrument] = (new_base >> 6) % WORDS
            return (int(allowed), 0, None, None)
        raise ValueError(op)


def walk_order(slots, side, reverse, base):
    """Slots of a pair in walk order for a window base: best first unless reversed."""
    start = (base >> 6) % WORDS

    def offset(slot):
        return (slot - start * 64) % WINDOW

    descending = (side == BUY) != bool(reverse)
    return sorted(slots, key=offset, reverse=descending)


def walk_next(slots, side, reverse, base, after=None, inclusive=False):
    """First slot in walk order at or past a position, or None past the end of the window."""
    start = (base >> 6) % WORDS
    descending = (side == BUY) != bool(reverse)
    for slot in walk_order(slots, side, reverse, base):
        if after is None:
            return slot
        here, there = (slot - start * 64) % WINDOW, (after - start * 64) % WINDOW
        if here == there and inclusive:
            return slot
        if (here < there) if descending else (here > there):
            return slot
    return None
