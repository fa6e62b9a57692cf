import zlib

CRC16_POLY = 0x1021
CRC16_INIT = 0xFFFF


def crc16_bitwise(crc, value, width):
    for index in reversed(range(width)):
        feedback = ((crc >> 15) ^ (value >> index)) & 1
        crc = (crc << 1) & 0xFFFF
        if feedback:
            crc ^= CRC16_POLY
    return crc


def _byte_table():
    table = []
    for byte in range(256):
        crc = byte << 8
        for _ in range(8):
            crc = ((crc << 1) ^ CRC16_POLY if crc & 0x8000 else crc << 1) & 0xFFFF
        table.append(crc)
    return table


_TABLE = _byte_table()


def crc16_update(crc, data):
    for byte in data:
        crc = ((crc << 8) & 0xFFFF) ^ _TABLE[(crc >> 8) ^ byte]
    return crc


def crc16(data, crc=CRC16_INIT):
    return crc16_update(crc, data)


def crc16_words(words, crc=CRC16_INIT):
    return crc16_update(crc, b"".join((w & 0xFFFFFFFF).to_bytes(4, "big") for w in words))


def crc32(data):
    return zlib.crc32(data)
