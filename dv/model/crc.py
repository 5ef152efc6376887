# ==============================================================================
# crc.py : CRC-32C of the aggregation header
# ==============================================================================

POLYNOMIAL_REFLECTED = 0x82F63B78
INITIAL_VALUE        = 0xFFFFFFFF
FINAL_XOR            = 0xFFFFFFFF


def crc32c_bitwise(data: bytes) -> int:
    crc = INITIAL_VALUE
    for byte in data:
        crc ^= byte
        for _ in range(8):
            if crc & 1:
                crc = (crc >> 1) ^ POLYNOMIAL_REFLECTED
            else:
                crc >>= 1
    return crc ^ FINAL_XOR


def _build_table():
    table = []
    for index in range(256):
        crc = index
        for _ in range(8):
            if crc & 1:
                crc = (crc >> 1) ^ POLYNOMIAL_REFLECTED
            else:
                crc >>= 1
        table.append(crc)
    return table


_TABLE = _build_table()


def crc32c(data: bytes) -> int:
    crc = INITIAL_VALUE
    for byte in data:
        crc = (crc >> 8) ^ _TABLE[(crc ^ byte) & 0xFF]
    return crc ^ FINAL_XOR
