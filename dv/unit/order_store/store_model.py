"""Reference model of the order store: fields, allocation order and ownership."""

import collections

STORE_READ, STORE_WRITE, STORE_ALLOC, STORE_FREE, STORE_OWN_FIND = range(5)
OP_NAMES = ["READ", "WRITE", "ALLOC", "FREE", "OWN_FIND"]
HANDLE_BITS = 14
BODY_BITS = 51
NUM_SESSIONS = 8


class StoreModel:
    """Handles come from a bump pointer, then from a FIFO of freed handles."""

    def __init__(self, num_handles):
        self.num_handles = num_handles
        self.bump = 0
        self.free_fifo = collections.deque()
        self.owner = {}
        # Field values as last written; None where the store may hold anything
        self.next = {}
        self.prev = {}
        self.body = {}
        self.allocated = collections.deque(maxlen=64)

    def next_alloc(self):
        if self.bump < self.num_handles:
            return self.bump
        if self.free_fifo:
            return self.free_fifo[0]
        return None

    def alloc(self, session):
        handle = self.next_alloc()
        if handle is None:
            return {"found": 0}
        if self.bump < self.num_handles:
            self.bump += 1
        else:
            self.free_fifo.popleft()
        self.owner[handle] = session
        self.allocated.append(handle)
        # The free list threads through next links, so a reused handle's link is unknown
        self.next.pop(handle, None)
        return {"found": 1, "handle": handle}

    def free(self, handle, session, relink=None):
        """relink is (handle, prev link) of another live order whose prev link the free writes."""
        assert self.owner.get(handle) == session, "free of a handle the session does not own"
        del self.owner[handle]
        self.free_fifo.append(handle)
        if relink is not None:
            target, prev_link = relink
            assert target in self.owner, "relink of a free handle"
            self.prev[target] = prev_link
        return {"found": 1, "handle": handle}

    def write(self, handle, we_next, we_prev, we_body, next_link, prev_link, body):
        if we_next:
            self.next[handle] = next_link
        if we_prev:
            self.prev[handle] = prev_link
        if we_body:
            self.body[handle] = body
        return {"found": 1, "handle": handle}

    def read(self, handle):
        return {"found": 1, "handle": handle, "next": self.next.get(handle),
                "prev": self.prev.get(handle), "body": self.body.get(handle)}

    def own_find(self, session, bound=0):
        owned = [h for h, s in self.owner.items() if s == session and h >= bound]
        if not owned:
            return {"found": 0}
        return {"found": 1, "handle": min(owned)}

    def recent(self):
        """Up to 64 of the most recently allocated handles that are still live."""
        return [h for h in self.allocated if h in self.owner]

    def live(self):
        return len(self.owner)
