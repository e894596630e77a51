# Pronghorn-LDPC reference model

from .code import Code, TableWord, read_table, write_table
from .ldpc import DecodeStatus, decode, stall_cycles

__all__ = [
    "Code",
    "TableWord",
    "read_table",
    "write_table",
    "DecodeStatus",
    "decode",
    "stall_cycles",
]
