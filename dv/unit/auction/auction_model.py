"""Uncross price by the specification's chain of rules, computed straight from the level totals."""

SUM_BITS = 46
WINDOW = 512


def uncross(bids, asks, reference):
    """Return (price, volume, rule) for a crossed book, or None when it is not crossed.

    bids and asks map price to level total. rule is the number of the rule that left one
    candidate (5 when the higher price decided).
    """
    if not bids or not asks:
        return None
    best_bid = max(bids)
    best_ask = min(asks)
    if best_bid < best_ask:
        return None

    rows = []
    for price in sorted(set(bids) | set(asks)):
        if not best_ask <= price <= best_bid:
            continue
        bid_total = sum(quantity for level, quantity in bids.items() if level >= price)
        ask_total = sum(quantity for level, quantity in asks.items() if level <= price)
        assert bid_total < 1 << SUM_BITS and ask_total < 1 << SUM_BITS
        rows.append({"price": price, "bid": bid_total, "ask": ask_total,
                     "volume": min(bid_total, ask_total),
                     "surplus": abs(bid_total - ask_total)})

    largest = max(row["volume"] for row in rows)
    rows = [row for row in rows if row["volume"] == largest]
    if len(rows) == 1:
        return rows[0]["price"], largest, 1

    smallest = min(row["surplus"] for row in rows)
    rows = [row for row in rows if row["surplus"] == smallest]
    if len(rows) == 1:
        return rows[0]["price"], largest, 2

    if all(row["bid"] > row["ask"] for row in rows):
        return max(row["price"] for row in rows), largest, 3
    if all(row["bid"] < row["ask"] for row in rows):
        return min(row["price"] for row in rows), largest, 3

    nearest = min(abs(row["price"] - reference) for row in rows)
    rows = [row for row in rows if abs(row["price"] - reference) == nearest]
    if len(rows) == 1:
        return rows[0]["price"], largest, 4
    return max(row["price"] for row in rows), largest, 5


def candidates(bids, asks):
    """Number of candidate prices of a crossed book."""
    if not bids or not asks or max(bids) < min(asks):
        return 0
    return len([price for price in set(bids) | set(asks) if min(asks) <= price <= max(bids)])
