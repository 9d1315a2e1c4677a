import random
from collections import Counter

import cocotb
from skmodel import lpm, regs, rulegen
from skmodel.geometry import even_bounds

from env.base_test import full_rate_faults
from env.clocking import cycle_now

HOP_MASK = 0xFFFF
ROUTE_ID_SHIFT = 16
ROUTE_ID_MASK = 0x7FFF
ROUTE_HIT_SHIFT = 31
RESERVED_SHIFT = 35
IPV4_WIDTH = 32
IPV6_WIDTH = 128
MAPPED_IPV4 = 0xFFFF << 32
# entries of a packed block as (length past the block's own, index at that length),
# None for a host route
PACKED_CHAINS = {
    8: ((0, 0), (1, 0), (2, 0), (3, 0), (3, 1), (4, 0), (5, 0), None),
    4: ((0, 0), (1, 0), (3, 1), None),
}


def sideband(tuser):
    """(route_hit, route_id, next_hop, reserved bits) of a TUSER word."""
    return (
        tuser >> ROUTE_HIT_SHIFT & 1,
        tuser >> ROUTE_ID_SHIFT & ROUTE_ID_MASK,
        tuser & HOP_MASK,
        tuser >> RESERVED_SHIFT,
    )


async def route_region(control, region, slot, slots):
    """Bounds of a region of the last pipeline, the ``slot``-th of ``slots`` equal parts."""
    geometry = control.env.scoreboard.reference.geometry
    bounds = even_bounds(geometry, geometry.last_pipeline, slot, slots)
    await control.set_bounds(geometry.last_pipeline, region, bounds)
    return bounds


async def load_table(control, table, entries, region, bounds):
    """Writes a route table into a FREE region of the last pipeline and makes it
    current with a route commit; returns the image and the commit record."""
    image = await control.load_route_table(entries, region, bounds)
    await control.arm_route(table, image.descriptor)
    record = await control.commit_route_ok(table)
    return image, record


def family_tables(seed, count, id_space, ipv4_table, ipv6_table):
    """One IPv4 and one IPv6 forwarding table without a default route, route IDs
    kept apart."""
    return {
        ipv4_table: rulegen.route_set(
            seed, "ipv4", count, default_route=False, id_space=id_space, first_id=0
        ),
        ipv6_table: rulegen.route_set(
            seed, "ipv6", count, default_route=False, id_space=id_space, first_id=count
        ),
    }


def directed_routes(family, prefixes, first_id):
    """Route entries for (prefix, length, next hop) triples of one family's own form."""
    return [
        (rulegen.route_rule(family, prefix, length, first_id + index), hop)
        for index, (prefix, length, hop) in enumerate(prefixes)
    ]


def merge_routes(entries, extra):
    """``entries`` without the prefixes that ``extra`` gives, then ``extra``."""
    taken = {(rule.dst_value, rule.dst_len) for rule, _ in extra}
    kept = [pair for pair in entries if (pair[0].dst_value, pair[0].dst_len) not in taken]
    return kept + list(extra)


def other_hops(entries, seed):
    """The same entries, every next hop replaced by a different one."""
    rng = random.Random(seed)
    changed = []
    for rule, hop in entries:
        other = rng.randrange(HOP_MASK)
        changed.append((rule, other + 1 if other >= hop else other))
    return changed


def packed_routes(family, count, leaf_size, seed, first_id=0):
    """``count`` nested prefixes that a tree can hold in exactly ``count`` leaf slots.

    Each block of ``leaf_size`` entries is a prefix, prefixes nested inside it
    and one host route, all inside the block, and the blocks are consecutive
    and disjoint, so no entry needs a copy in a second leaf.
    """
    chain = PACKED_CHAINS[leaf_size]
    if count % leaf_size:
        raise ValueError(f"{count} routes do not fill leaves of {leaf_size}")
    rng = random.Random(f"packed/{family}/{seed}/{count}")
    width = IPV4_WIDTH if family == "ipv4" else IPV6_WIDTH
    blocks = count // leaf_size
    block_bits = max(1, (blocks - 1).bit_length())
    block_length = 21 if family == "ipv4" else 48
    top = block_length - block_bits
    if family == "ipv4":
        base = rng.randrange(1, 224) << 24 & ~((1 << (width - top)) - 1) & ((1 << width) - 1)
    else:
        base = rulegen.IPV6_GLOBAL | rng.getrandbits(125)
        base &= ~((1 << (width - top)) - 1)
    ids = list(range(first_id, first_id + count))
    rng.shuffle(ids)
    entries = []
    for block in range(blocks):
        value = base | block << (width - block_length)
        for link in chain:
            if link is None:
                prefix, length = value | rng.getrandbits(width - block_length), width
            else:
                length = block_length + link[0]
                prefix = value | link[1] << (width - length)
            rule = rulegen.route_rule(family, prefix, length, ids[len(entries)])
            entries.append((rule, rng.randrange(HOP_MASK + 1)))
    return entries


def mapped_form(keys):
    """IPv4 keys sent as IPv6 keys inside ::ffff:0:0/96."""
    return [
        key.replace(ipv4=0, src_addr=key.src_mapped, dst_addr=key.dst_mapped, reserved=0)
        for key in keys
    ]


def searcher(entries, family):
    """Plain longest-prefix search over the entries of one family's table."""
    return lpm.LongestPrefix(lpm.from_routes(entries, family))


class MappedSearch:
    """Longest-prefix search of a table as the block walks it: an IPv4 key by its
    mapped address ::ffff:a.b.c.d among every entry, whatever family they were
    written for."""

    def __init__(self, entries):
        self.search = searcher(entries, "ipv6")

    def lookup(self, family, address):
        if family == "ipv4":
            address |= MAPPED_IPV4
        return self.search.lookup("ipv6", address)


def miss_keys(entries, count, seed, profile, family, tries=40):
    """Keys of one family whose destination lies in no prefix of the table."""
    search = searcher(entries, family)
    keys = []
    for attempt in range(tries):
        for key in rulegen.route_keys(entries, count, f"{seed}/{attempt}", profile, family):
            if search.lookup(*lpm.key_address(key)) is None:
                keys.append(key)
        if len(keys) >= count:
            return keys[:count]
    raise AssertionError(f"only {len(keys)} of {count} {family} keys miss the table")


def hit_keys(entries, count, seed, profile, family, tries=40):
    """Keys of one family whose destination lies in some prefix of the table."""
    search = searcher(entries, family)
    keys = []
    for attempt in range(tries):
        for key in rulegen.route_keys(entries, count, f"{seed}/{attempt}", profile, family):
            if search.lookup(*lpm.key_address(key)) is not None:
                keys.append(key)
        if len(keys) >= count:
            return keys[:count]
    raise AssertionError(f"only {len(keys)} of {count} {family} keys hit the table")


class NextHopCheck:
    """Checks the route fields of every result against a plain longest-prefix
    search of the key's own family, apart from the reference model.

    ``routes(key, cycle)`` gives (search or None, default next hop) for a key
    accepted in ``cycle``, or None to leave the key out.
    """

    def __init__(self, scoreboard, routes):
        self.routes = routes
        self.errors = []
        self.counts = Counter()
        scoreboard.listeners.append(self.check)

    def check(self, accept, beat, expected, actual):
        key = accept.key
        chosen = self.routes(key, accept.cycle)
        if chosen is None:
            return
        search, default = chosen
        family, address = lpm.key_address(key)
        hop = None if search is None else search.lookup(family, address)
        wanted = (0, default) if hop is None else (1, hop)
        hit, route_id, next_hop, reserved = sideband(beat.tuser)
        if (hit, next_hop) != wanted or reserved or (not hit and route_id):
            self.errors.append(
                f"key accepted in cycle {accept.cycle} (profile {key.profile}, {family} "
                f"{address:#x}): route_hit {hit} next_hop {next_hop:#06x} route_id {route_id} "
                f"reserved {reserved:#x}, longest prefix gives route_hit {wanted[0]} "
                f"next_hop {wanted[1]:#06x}"
            )
            # the first mismatch ends the test with the message verify would give
            assert not self.errors, f"{len(self.errors)} next hops disagree, first: {self.errors[0]}"
        self.counts[(key.profile, family, "hit" if hop is not None else "miss")] += 1

    def verify(self, wanted):
        """Fails on any mismatch, and unless every (profile, family, outcome) of
        ``wanted`` was checked at least as often as it gives."""
        assert not self.errors, f"{len(self.errors)} next hops disagree, first: {self.errors[0]}"
        short = {
            item: self.counts[item] for item, least in wanted.items() if self.counts[item] < least
        }
        assert not short, f"too few results checked by longest prefix: {short} of {wanted}"


async def check_route_counters(control, scoreboard):
    """Counters 11 and 12 against the route hits and misses of the checked results."""
    kinds = scoreboard.kinds
    hits = await control.counter(regs.COUNT_ROUTE_HITS)
    misses = await control.counter(regs.COUNT_ROUTE_MISSES)
    assert (hits, misses) == (kinds["route_hit"], kinds["route_miss"]), (
        f"route hit and miss counters {hits} and {misses}, expected {kinds['route_hit']} "
        f"and {kinds['route_miss']}"
    )


def check_full_rate(test, first):
    """Every window of eight cycles from the key accepted ``first`` on took seven keys."""
    cycles = test.env.keys.monitor.cycles[first:]
    assert len(cycles) > 16, "too few keys accepted at full rate"
    faults = full_rate_faults(cycles, cycles[0], cycles[-1])
    assert not faults, f"{len(faults)} windows without seven keys, first at {faults[0]}"


async def send_full_rate(test, keys):
    """Sends a list of keys back to back and checks that they went in at full rate."""
    first = len(test.env.keys.monitor.cycles)
    await test.send_keys([(key, key.to_int()) for key in keys])
    check_full_rate(test, first)


async def full_rate(test, draw, during, settle=0, check=True):
    """Offers keys from ``draw()`` in every cycle while the coroutine ``during``
    runs and for ``settle`` cycles after it, and returns the result of
    ``during``. With ``check`` every window of eight cycles must have taken
    seven keys, which back-pressure on the result port does not allow."""
    task = cocotb.start_soon(during)
    monitor = test.env.keys.monitor
    first = len(monitor.cycles)
    end = []

    def stream():
        while True:
            if task.done():
                if not end:
                    end.append(cycle_now() + settle)
                if cycle_now() >= end[0]:
                    return
            key = draw()
            yield key, key.to_int()

    await test.send_keys(stream())
    result = await task
    if check:
        check_full_rate(test, first)
    return result

