"""Packed layouts of the Dentex-PP configuration words."""

# Enumerations
PARSE_CONTINUE, PARSE_ACCEPT, PARSE_REJECT = 0, 1, 2

CFG_GLOBAL = 0
CFG_PARSE_TCAM = 1
CFG_PARSE_ACTION = 2
CFG_XBAR = 3
CFG_HASH = 4
CFG_TABLE = 5
CFG_ACTION = 6
CFG_EMIT = 7
CFG_CSUM = 8

GLOBAL_PARSE_START = 0
GLOBAL_FIRST_TABLE = 1
GLOBAL_HDR_GROWTH = 2

TABLE_EXACT = 0
TABLE_TERNARY = 1
TABLE_LPM4 = 2
TABLE_LPM6 = 3
TABLE_END = 0xFF

ALU_OPS = {
    "nop": 0, "set": 1, "add": 2, "sub": 3, "and": 4, "or": 5, "xor": 6,
    "shl": 7, "shr": 8, "set_valid": 9, "clr_valid": 10,
}
OPERANDS = {"imm": 0, "data": 1, "container": 2, "hash": 3, "meta": 4, "stateful": 5}

DISP_NONE, DISP_DROP, DISP_PUNT = 0, 1, 2
PRED_ALWAYS, PRED_CONTAINER_BIT, PRED_VALID_BIT, PRED_COMPARE = 0, 1, 2, 3
COMPARES = {"eq": 0, "ne": 1, "lt": 2, "ge": 3, "gt": 4, "le": 5}

CSUM_OFF, CSUM_INCREMENTAL, CSUM_RECOMPUTE, CSUM_UDP = 0, 1, 2, 3

TOK_EXACT_INSERT = 1
TOK_EXACT_DELETE = 2
TOK_EXACT_MODIFY = 3
TOK_TERNARY_WRITE = 5
TOK_LPM_WRITE = 7
TOK_REG_WRITE = 9
TOK_COUNTER_WRITE = 11
TOK_METER_WRITE = 13

SF_OPS = {"nop": 0, "reg_read": 1, "reg_write": 2, "reg_add": 3, "reg_min": 4, "reg_max": 5,
          "reg_cwrite": 6, "count": 7, "meter": 8, "meter_aware": 9}
SF_INDEX_NONE, SF_INDEX_DATA, SF_INDEX_HASH = 0, 1, 2

LPM_SEGMENT, LPM_POOL, LPM_RECORD, LPM_TRIE0 = 0, 1, 2, 8

RSN_NO_MATCH = 7
RSN_REJECT_FIRST = 16
RSN_ACTION_FIRST = 32

NUM_C8, NUM_C16, NUM_C32 = 32, 48, 32
C16_BASE = NUM_C8
C32_BASE = NUM_C8 + NUM_C16
NUM_CONTAINERS = NUM_C8 + NUM_C16 + NUM_C32
XBAR_META_BASE = NUM_C8 + 2 * NUM_C16 + 4 * NUM_C32
XBAR_ZERO = 511

REG_PUNT_MASK_LO = 0x0030
REG_PUNT_MASK_HI = 0x0034


def pack(fields):
    """Pack (width, value) pairs, the first pair most significant."""
    result = 0
    for width, value in fields:
        if value < 0 or value >= (1 << width):
            raise ValueError(f"value {value:#x} does not fit {width} bits")
        result = (result << width) | value
    return result


def pack_array(width, elements):
    """Pack a packed array, element 0 least significant."""
    result = 0
    for value in reversed(elements):
        if value < 0 or value >= (1 << width):
            raise ValueError(f"element {value:#x} does not fit {width} bits")
        result = (result << width) | value
    return result


def container_width(index):
    if index < C16_BASE:
        return 1
    if index < C32_BASE:
        return 2
    return 4


def phv_byte(index):
    """Crossbar selector of the first byte of a container."""
    if index < C16_BASE:
        return index
    if index < C32_BASE:
        return NUM_C8 + 2 * (index - C16_BASE)
    return NUM_C8 + 2 * NUM_C16 + 4 * (index - C32_BASE)


def match_field(offset=None):
    return 0 if offset is None else pack([(1, 1), (5, offset)])


def extract_op(container, offset):
    return pack([(1, 1), (7, container), (6, offset)])


def hdr_length(add=0, field_offset=None, mask=0, shift=0, scale=0):
    from_field = 0 if field_offset is None else 1
    return pack([(1, from_field), (5, field_offset or 0), (16, mask), (4, shift), (3, scale),
                 (9, add)])


def parse_action(end_code, reject_reason, next_state, length, min_length, next_match, extracts):
    matches = [match_field(o) for o in next_match] + [0] * (4 - len(next_match))
    ops = [extract_op(c, o) for c, o in extracts]
    if len(ops) > 16:
        raise ValueError("more than 16 extract ops")
    ops += [0] * (16 - len(ops))
    return pack([(2, end_code), (6, reject_reason), (8, next_state), (38, length),
                 (9, min_length), (4, 0), (24, pack_array(6, matches)),
                 (224, pack_array(14, ops))])


def parse_key(fields, state):
    return pack([(64, pack_array(16, fields)), (8, state)])


def parse_tcam(state, values, cares):
    return pack([(1, 1), (72, parse_key(values, state)), (72, parse_key(cares, 0xFF))])


def parse_start(state, match):
    matches = [match_field(o) for o in match] + [0] * (4 - len(match))
    return pack([(8, state), (24, pack_array(6, matches))])


def xbar_slice(selectors):
    return pack_array(9, selectors)


def hash_cfg(polynomial, byte_mask):
    return pack([(32, polynomial), (64, byte_mask)])


def table_cfg(enable, default_action, default_data, index_src=0, hash_unit=0, data_lsb=0):
    return pack([(1, enable), (5, default_action), (64, default_data), (2, index_src),
                 (2, hash_unit), (6, data_lsb)])


def sf_instr(op="nop", src="imm", select=0):
    return pack([(4, SF_OPS[op]), (3, OPERANDS[src]), (7, select)])


def alu_instr(op, src, select, imm):
    return pack([(4, ALU_OPS[op]), (3, OPERANDS[src]), (7, select), (16, imm)])


def meta_op(value=None, data_byte=None):
    if value is None and data_byte is None:
        return 0
    if data_byte is not None:
        return pack([(1, 1), (1, 1), (3, data_byte), (16, 0)])
    return pack([(1, 1), (1, 0), (3, 0), (16, value)])


def next_pred(kind=PRED_ALWAYS, container=0, bit_index=0, compare="eq", imm=0,
              next_true=TABLE_END, next_false=TABLE_END):
    return pack([(2, kind), (7, container), (5, bit_index), (3, COMPARES[compare]), (32, imm),
                 (8, next_true), (8, next_false)])


def meta_instr(pred, disposition=DISP_NONE, reason=0, port=0, queue=0, session=0, trunc=0,
               scratch=0, stateful=0):
    return pack([(65, pred), (14, stateful), (2, disposition), (6, reason), (21, port),
                 (21, queue), (21, session), (21, trunc), (21, scratch)])


def emit_slice(containers):
    refs = [pack([(1, 1), (7, c)]) for c in containers]
    refs += [0] * (64 - len(refs))
    return pack_array(8, refs)


def csum_cfg(mode, field, covered, odd=()):
    covered_bits = sum(1 << c for c in covered)
    odd_bits = sum(1 << c for c in odd)
    return pack([(2, mode), (7, field), (112, covered_bits), (112, odd_bits)])


def exact_entry(epoch_mask, action_id, action_data, key):
    return pack([(2, epoch_mask), (5, action_id), (64, action_data), (128, key)])


def key_value(key_bytes):
    """Exact key: key byte 0 is the most significant of 128 bits."""
    padded = list(key_bytes) + [0] * (16 - len(key_bytes))
    return int.from_bytes(bytes(padded), "big")


def crc32(polynomial, data):
    """CRC, MSB first, initial value zero, no reflection and no final xor."""
    register = 0
    for byte in data:
        for bit in range(7, -1, -1):
            feedback = ((register >> 31) & 1) ^ ((byte >> bit) & 1)
            register = (register << 1) & 0xFFFFFFFF
            if feedback:
                register ^= polynomial
    return register


def ternary_entry(valid, epoch_mask, action_id, action_data, value, care):
    return pack([(1, valid), (2, epoch_mask), (5, action_id), (64, action_data), (160, value),
                 (160, care)])


def lpm_addr(memory, index):
    return (memory << 20) | index


def lpm_record(action_id, action_data):
    return pack([(5, action_id), (64, action_data)])


def trie_entry(child, next_hop):
    return pack([(5, child), (12, next_hop)])


def meter_entry(cir, pir, cbs, pbs, tc=0, tp=0, last=0):
    return pack([(32, last), (40, tp), (40, tc), (24, pbs), (24, cbs), (24, pir), (24, cir)])
