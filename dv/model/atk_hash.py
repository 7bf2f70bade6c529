"""Key hash of the join: CRC-64/ECMA-182 and CRC-32C, MSB first, seeded."""

CRC64_POLY = 0x42F0E1EBA9EA3693
CRC32_POLY = 0x1EDC6F41
MASK64 = (1 << 64) - 1
MASK32 = (1 << 32) - 1


def _crc_msb_first(data, poly, init, width):
    top = 1 << (width - 1)
    mask = (1 << width) - 1
    crc = init & mask
    for byte in data:
        crc ^= byte << (width - 8)
        for _ in range(8):
            if crc & top:
                crc = ((crc << 1) ^ poly) & mask
            else:
                crc = (crc << 1) & mask
    return crc


def _table(poly, width):
    return [_crc_msb_first(bytes([byte]), poly, 0, width) for byte in range(256)]


TABLE64 = _table(CRC64_POLY, 64)
TABLE32 = _table(CRC32_POLY, 32)


def _crc_table(data, table, init, width):
    mask = (1 << width) - 1
    shift = width - 8
    crc = init & mask
    for byte in data:
        crc = ((crc << 8) & mask) ^ table[(crc >> shift) ^ byte]
    return crc


def crc64(data, seed):
    return _crc_table(data, TABLE64, seed, 64)


def crc32c(data, seed):
    return _crc_table(data, TABLE32, seed & MASK32, 32)


def key_hash(key, domain, seed, num_banks, num_buckets):
    """Return (fp, bank, bucket0, bucket1) for a 32-byte key."""
    assert len(key) == 32
    data = bytes(key) + bytes([domain & 0xFF])
    h64 = crc64(data, seed)
    h32 = crc32c(data, seed)
    fp = h64 & ((1 << 48) - 1)
    bank = ((h64 >> 48) & 0x7) % num_banks
    bucket0 = ((h64 >> 51) & 0x7FF) % num_buckets
    bucket1 = (h32 & 0x7FF) % num_buckets
    return fp, bank, bucket0, bucket1


if __name__ == "__main__":
    # Check values of the unseeded CRCs on "123456789"
    check = b"123456789"
    print("crc64 %016x" % crc64(check, 0))
    print("crc32c %08x" % crc32c(check, 0))
    for seed in (0, 0x0123456789ABCDEF, (1 << 64) - 1):
        data = bytes(range(33))
        assert crc64(data, seed) == _crc_msb_first(data, CRC64_POLY, seed, 64)
        assert crc32c(data, seed) == _crc_msb_first(data, CRC32_POLY, seed & MASK32, 32)
    print("table and bitwise forms agree")
