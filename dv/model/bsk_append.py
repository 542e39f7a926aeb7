#!/usr/bin/env python3
# ============================================================================
# bsk_append.py : append packets, translation checks and sector writes
# ============================================================================

from dataclasses import dataclass

import numpy as np

import bsk_model as bm

# ============================================================================
# Constants
# ============================================================================

BEAT_BYTES     = 64
HEADER_BYTES   = 0x1E
PAGE_TOKENS    = 64

FC_APPEND_FORMAT = 10
FC_APPEND_XLATE  = 11
FC_APPEND_WRITE  = 12
FS_APPEND        = 3
QUEUE_APPEND     = 0xF
CLUSTER_NONE     = 0xFF

ENTRY_VALID      = 1 << 31
POOL_DEFAULT     = 0x800000

# ============================================================================
# Header
# ============================================================================


@dataclass
class Header:
    bt_base: int
    kv_base: int
    token: int
    bt_length: int
    tag: int
    head_dim: int
    tenant: int

    def pack(self, rng=None):
        data = bytearray(BEAT_BYTES)
        data[0x00:0x08] = int(self.bt_base & (2**64 - 1)).to_bytes(8, "little")
        data[0x08:0x10] = int(self.kv_base & (2**64 - 1)).to_bytes(8, "little")
        data[0x10:0x14] = int(self.token & 0xFFFFFFFF).to_bytes(4, "little")
        data[0x14:0x18] = int(self.bt_length & 0xFFFFFFFF).to_bytes(4, "little")
        data[0x18:0x1C] = int(self.tag & 0xFFFFFFFF).to_bytes(4, "little")
        data[0x1C] = self.head_dim & 0xFF
        data[0x1D] = self.tenant & 0xFF
        # bytes past the fields are ignored by the block
        if rng is not None:
            data[HEADER_BYTES:] = bytes(int(x) for x in rng.integers(0, 256, BEAT_BYTES - HEADER_BYTES))
        return bytes(data)

    def well_formed(self):
        return (self.head_dim in (64, 128) and self.kv_base % 4096 == 0
                and self.bt_base % 64 == 0 and self.token < bm.MAX_CONTEXT)

    @property
    def lpage(self):
        return self.token // PAGE_TOKENS

    def beats(self):
        """Beats of a well-formed packet: header, K row, V row."""
        return 1 + 2 * (2 * self.head_dim // BEAT_BYTES)


def row_bytes(row, rng=None):
    """A K or V row in 16-bit containers as a query row, upper nibble noise."""
    out = bytearray()
    for value in row:
        noise = int(rng.integers(0, 16)) if rng is not None else 0
        out += ((int(value) & 0xFFF) | (noise << 12)).to_bytes(2, "little")
    return bytes(out)


def packet(header, krow, vrow, rng=None):
    """Beats of one packet as (64 bytes, last) pairs."""
    body = header.pack(rng) + row_bytes(krow, rng) + row_bytes(vrow, rng)
    beats = [body[n:n + BEAT_BYTES] for n in range(0, len(body), BEAT_BYTES)]
    return [(beat, n == len(beats) - 1) for n, beat in enumerate(beats)]

# ============================================================================
# Translation of the append path
# ============================================================================


def entry_word(ppn, tenant, valid=True):
    return (ENTRY_VALID if valid else 0) | ((tenant & 0xFF) << 23) | (ppn & 0x7FFFFF)


def translate(header, entry, tenant_check=True, pool=POOL_DEFAULT):
    """Fault cause order of the datasheet, then the ppn. The append path
    reports every cause as APPEND_XLATE, so only the outcome is returned."""
    if header.lpage >= header.bt_length:
        return "PAGE_BOUND", None
    if not entry & ENTRY_VALID:
        return "ENTRY_INVALID", None
    if tenant_check and ((entry >> 23) & 0xFF) != header.tenant:
        return "TENANT", None
    ppn = entry & 0x7FFFFF
    if ppn >= pool:
        return "POOL_BOUND", None
    return None, ppn

# ============================================================================
# Sector writes
# ============================================================================


def key_sector(kv_base, ppn, head_dim, plane, sector):
    return kv_base + ppn * 192 * head_dim + plane * 8 * head_dim + sector * 64


def value_sector(kv_base, ppn, head_dim, plane, sector):
    return kv_base + ppn * 192 * head_dim + 96 * head_dim + sector * 768 + plane * 64


def token_place(head_dim, token):
    tps = bm.tokens_per_sector(head_dim)
    page_token = token % PAGE_TOKENS
    return page_token // tps, page_token % tps


def sector_addresses(kv_base, ppn, head_dim, token):
    """The 24 sectors an append writes, 12 key planes then 12 value planes."""
    sector, _ = token_place(head_dim, token)
    return ([key_sector(kv_base, ppn, head_dim, k, sector) for k in range(bm.PLANES)]
            + [value_sector(kv_base, ppn, head_dim, k, sector) for k in range(bm.PLANES)])


def plane_bytes(row, plane):
    bits = bm.plane_bit(np.asarray(row).reshape(1, -1), plane).astype(np.uint8).reshape(-1)
    return np.packbits(bits, bitorder="little").tobytes()


def sector_writes(kv_base, ppn, head_dim, token, krow, vrow):
    """(byte address, data) of the token's bytes in each of the 24 sectors.
    Only these bytes are strobed."""
    sector, position = token_place(head_dim, token)
    offset = position * head_dim // 8
    writes = []
    for plane in range(bm.PLANES):
        writes.append((key_sector(kv_base, ppn, head_dim, plane, sector) + offset,
                       plane_bytes(krow, plane)))
    for plane in range(bm.PLANES):
        writes.append((value_sector(kv_base, ppn, head_dim, plane, sector) + offset,
                       plane_bytes(vrow, plane)))
    return writes


def self_check(seed=5):
    rng = np.random.default_rng(seed)
    for head_dim in (64, 128):
        keys = rng.integers(-2048, 2048, size=(64, head_dim))
        token = int(rng.integers(0, 64))
        page = {}
        for plane in range(bm.PLANES):
            bits = bm.plane_bit(keys, plane).astype(np.uint8)
            tps = bm.tokens_per_sector(head_dim)
            for s in range(64 // tps):
                line = np.packbits(bits[s * tps:(s + 1) * tps].reshape(-1), bitorder="little")
                page[key_sector(0, 0, head_dim, plane, s)] = line.tobytes()
        for addr, data in sector_writes(0, 0, head_dim, token, keys[token], keys[token])[:12]:
            line = page[addr & ~63]
            assert line[addr & 63:(addr & 63) + len(data)] == data, (head_dim, hex(addr))
        header = Header(0x1000, 0x10000, token, 4, 0x55, head_dim, 0x11)
        beats = packet(header, keys[token], keys[token], rng)
        assert len(beats) == header.beats() and beats[-1][1] and not beats[0][1]
    print("bsk_append self-check passed")


if __name__ == "__main__":
    self_check()
