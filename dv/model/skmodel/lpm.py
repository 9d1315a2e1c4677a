"""Plain longest-prefix search, kept apart from the model and the builder.

Entries are (prefix, length, family, next hop) in the family's own address
space: 32-bit IPv4 prefixes and 128-bit IPv6 prefixes. A lookup takes an
address of one family and searches that family's entries only, longest
length first. Nothing here imports the rest of the package.
"""

IPV4 = "ipv4"
IPV6 = "ipv6"
WIDTHS = {IPV4: 32, IPV6: 128}
MAPPED_IPV4 = 0xFFFF << 32


class LongestPrefix:
    def __init__(self, entries):
        self.tables = {family: {} for family in WIDTHS}
        for prefix, length, family, hop in entries:
            self.add(prefix, length, family, hop)

    def add(self, prefix, length, family, hop):
        width = WIDTHS[family]
        if not 0 <= length <= width:
            raise ValueError(f"{family} prefix length {length}")
        if prefix < 0 or prefix >> width:
            raise ValueError(f"{family} prefix {prefix:#x} is wider than {width} bits")
        host = width - length
        if prefix & ((1 << host) - 1):
            raise ValueError(f"{family} prefix {prefix:#x}/{length} has host bits set")
        bucket = self.tables[family].setdefault(length, {})
        network = prefix >> host
        if bucket.get(network, hop) != hop:
            raise ValueError(f"{family} prefix {prefix:#x}/{length} given two next hops")
        bucket[network] = hop

    def lookup(self, family, address):
        """Next hop of the longest prefix of ``family`` holding ``address``, or None."""
        width = WIDTHS[family]
        if address < 0 or address >> width:
            raise ValueError(f"{family} address {address:#x} is wider than {width} bits")
        table = self.tables[family]
        for length in sorted(table, reverse=True):
            hop = table[length].get(address >> (width - length))
            if hop is not None:
                return hop
        return None

    def __len__(self):
        return sum(len(bucket) for table in self.tables.values() for bucket in table.values())


def from_routes(pairs, family):
    """Entries of one family from (route entry, next hop) pairs.

    Only the destination prefix of each entry is read. An IPv4 entry must
    hold an IPv4-mapped prefix (``::ffff:0:0/96`` or longer), which is taken
    back to its 32-bit form.
    """
    entries = []
    for rule, hop in pairs:
        length = min(rule.dst_len, 128)
        value = rule.dst_value & ~((1 << (128 - length)) - 1) & ((1 << 128) - 1)
        if family == IPV4:
            if length < 96 or value >> 32 != MAPPED_IPV4 >> 32:
                raise ValueError(f"route {rule.rule_id} is not an IPv4-mapped prefix")
            entries.append((value & 0xFFFFFFFF, length - 96, IPV4, hop))
        elif family == IPV6:
            entries.append((value, length, IPV6, hop))
        else:
            raise ValueError(f"family {family!r}")
    return entries


def key_address(key):
    """(family, destination address) of a key in its own family's form."""
    if key.ipv4:
        return IPV4, key.dst_addr & 0xFFFFFFFF
    return IPV6, key.dst_addr
