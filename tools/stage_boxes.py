#!/usr/bin/env python3
"""Append the macro boxes to one synthesis stage for eqcheck.

gatesyn packs its stages with gzip once they grow past its size limits, and
eqcheck reads one gzip member only, so a packed stage is unpacked, extended
and packed again as one member, with its header (and the provenance comment
in it) kept as written.
"""
import struct
import sys
import zlib

GZIP_MAGIC = b'\x1f\x8b'
FLAG_HCRC, FLAG_EXTRA, FLAG_NAME, FLAG_COMMENT = 2, 4, 8, 16

# A stage in gatesyn's short form has 's' in the extra flags byte and its
# length in the time field. eqcheck leaves out such a stage as "missing or too
# large" unless that length grows with the boxes.
SHORT_FORM = ord('s')


def header_length(raw):
    flags = raw[3]
    position = 10
    if flags & FLAG_EXTRA:
        position += 2 + (raw[10] | raw[11] << 8)
    for flag in (FLAG_NAME, FLAG_COMMENT):
        if flags & flag:
            position = raw.index(b'\0', position) + 1
    if flags & FLAG_HCRC:
        position += 2
    return position


def main():
    stage_path, boxes_path = sys.argv[1:3]
    with open(boxes_path, 'rb') as boxes_file:
        boxes = boxes_file.read()
    with open(stage_path, 'rb') as stage_file:
        raw = stage_file.read()
    if raw[:2] != GZIP_MAGIC:
        with open(stage_path, 'ab') as stage_file:
            stage_file.write(boxes)
        return
    start = header_length(raw)
    inflater = zlib.decompressobj(-zlib.MAX_WBITS)
    text = inflater.decompress(raw[start:]) + inflater.flush()
    if not inflater.eof:
        sys.exit(f'{stage_path}: cut gzip stream')
    text += boxes
    deflater = zlib.compressobj(6, zlib.DEFLATED, -zlib.MAX_WBITS)
    body = deflater.compress(text) + deflater.flush()
    trailer = struct.pack('<II', zlib.crc32(text) & 0xffffffff, len(text) & 0xffffffff)
    header = bytearray(raw[:start])
    if header[8] == SHORT_FORM:
        stated = struct.unpack('<I', header[4:8])[0]
        header[4:8] = struct.pack('<I', (stated + len(boxes)) & 0xffffffff)
    with open(stage_path, 'wb') as stage_file:
        stage_file.write(bytes(header) + body + trailer)


if __name__ == '__main__':
    main()
