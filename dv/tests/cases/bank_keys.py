"""Shared builder: 8-byte keys whose join operations land in chosen banks of the large build."""

import atk_config
import atk_hash


def keys_in_banks(domain, seed, banks, count, label):
    """Keys "LLLLNNNNNNNNNNNN" (label, then a running number) that hash into one of banks."""
    params = atk_config.BUILDS["large"]
    keys = []
    number = 0
    while len(keys) < count:
        text = "%04x%012x" % (label, number)
        key = bytes.fromhex(text) + bytes(24)
        bank = atk_hash.key_hash(key, domain, seed, params["NUM_BANKS"], params["NUM_BUCKETS"])[1]
        if bank in banks:
            keys.append(text)
        number += 1
    return keys


def bank_of(key, domain, seed):
    params = atk_config.BUILDS["large"]
    return atk_hash.key_hash(bytes.fromhex(key) + bytes(24), domain, seed, params["NUM_BANKS"],
                             params["NUM_BUCKETS"])[1]
