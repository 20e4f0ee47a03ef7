OK, CORRECTED, UNCORRECTABLE = "ok", "corrected", "uncorrectable"


def check_bits(data_bits):
    count = 0
    while (1 << count) < data_bits + count + 1:
        count += 1
    return count


def code_bits(data_bits):
    return data_bits + check_bits(data_bits) + 1


def data_positions(data_bits):
    positions = []
    position = 1
    while len(positions) < data_bits:
        if position & (position - 1):
            positions.append(position)
        position += 1
    return positions


def _syndrome(code, top):
    syndrome = 0
    for position in range(1, top + 1):
        if code >> position & 1:
            syndrome ^= position
    return syndrome


def encode(data, data_bits):
    top = code_bits(data_bits) - 1
    code = 0
    for index, position in enumerate(data_positions(data_bits)):
        if data >> index & 1:
            code |= 1 << position
    syndrome = _syndrome(code, top)
    for k in range(check_bits(data_bits)):
        if syndrome >> k & 1:
            code |= 1 << (1 << k)
    if bin(code).count("1") & 1:
        code |= 1
    return code


def extract(code, data_bits):
    return sum(1 << index for index, position in enumerate(data_positions(data_bits))
               if code >> position & 1)


def decode(code, data_bits):
    """Returns (data, status) by the rule of the Interface specification, Protected LUTs."""
    width = code_bits(data_bits)
    syndrome = _syndrome(code, width - 1)
    odd = bin(code).count("1") & 1
    if not odd and syndrome == 0:
        return extract(code, data_bits), OK
    if odd and syndrome < width:
        return extract(code ^ 1 << syndrome, data_bits), CORRECTED
    return None, UNCORRECTABLE
