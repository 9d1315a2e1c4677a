"""Register offsets and field macros read from include/sk_acl_regs.h.

The header is parsed at import time. Every ``SK_ACL_`` define is available
under its name without the prefix: plain values as ints (``regs.COMMIT``) and
function-like macros as functions (``regs.SPILL_STAGE(3)``,
``regs.COMMIT_WORD(profile, mask, spill)``). A name that the header lacks
raises AttributeError naming the header. Set SK_ACL_REGS_H to read another
copy of the header.
"""

from __future__ import annotations

import os
import re
from pathlib import Path

PREFIX = "SK_ACL_"

HEADER = Path(
    os.environ.get(
        "SK_ACL_REGS_H",
        Path(__file__).resolve().parents[3] / "include" / "sk_acl_regs.h",
    )
)

# names the testbench relies on; a header without them fails the import
REQUIRED = (
    "ID", "CONFIG0", "CONFIG1", "STATUS", "INT_STATUS", "INT_ENABLE", "FAIL_ACTION",
    "COMMIT", "COMMIT_STATUS", "DESC_DATA0", "DESC_DATA1", "DESC_WRITE",
    "REGION_SELECT", "REGION_BOUNDS", "REGION_STATE", "SPILL_STAGE", "SPILL_LOAD",
    "SPILL_DISARM", "SPILL_SELECT", "SPILL_STATE", "DEFAULT_ACTION", "COUNTER",
    "SCRUB_CONTROL", "SCRUB_PASSES", "INJECT", "INJECT_POS", "CORR_LAST", "UE_LOG",
    "UE_LOG_STATUS", "STATS_CMD", "STATS_STATUS", "STATS_PACKETS", "STATS_BYTES_LO",
    "STATS_BYTES_HI", "STATS_FLAGS", "ID_VALUE", "COMMIT_WORD", "DESC_WRITE_WORD",
    "REGION_SELECT_WORD", "REGION_BOUNDS_WORD", "SPILL_LOAD_WORD", "IMG_ADDR", "MEM_ID",
    "MEM_ID_ACTION", "COMMIT_OK", "COMMIT_NOT_ARMED", "COMMIT_REGION_BUSY",
    "COMMIT_ROWS_PENDING", "COMMIT_BAD_PROFILE", "COMMIT_BAD_MASK", "FAIL_NEXT_HOP",
    "ROUTE_SELECT", "DEFAULT_NEXT_HOP", "COMMIT_ROUTE_WORD", "DESC_WRITE_ROUTE_WORD",
    "COMMIT_ROUTE_CONFLICT", "COMMIT_BAD_TABLE", "INJECT_LANE_WORD", "INJECT_LANE", "ERR_LANE",
    "METER_CMD", "METER_CLASS", "METER_PEAK_FINISH", "METER_COMMIT_FINISH", "METER_APPLY",
    "METER_CONTROL", "METER_SWEEP", "METER_PEAK_RATE", "METER_COMMIT_RATE", "METER_PEAK_BURST",
    "METER_COMMIT_BURST", "METER_PROFILE_CONTROL", "METER_PEAK_CLOCK", "METER_COMMIT_CLOCK",
    "METER_CMD_WORD", "MEM_ID_METER", "COUNT_GREEN", "COUNT_YELLOW", "COUNT_RED",
)

_DEFINE = re.compile(r"^\s*#\s*define\s+(\w+)(\(([^)]*)\))?\s*(.*)$")
_SUFFIX = re.compile(r"\b(0[xX][0-9a-fA-F]+|\d+)([uU]?[lL]{0,2}|[lL]{1,2}[uU]?)\b")
_CAST = re.compile(r"\(\s*(unsigned|signed)?\s*(long\s+long|long|int|short|char)\s*\)")
_ALLOWED = re.compile(r"^[\w\s()+\-*/<>&|^~,]*$")


class HeaderError(Exception):
    pass


def _to_python(text, name):
    expression = _CAST.sub("", text)
    expression = _SUFFIX.sub(lambda match: match.group(1), expression)
    if "/" in expression:
        expression = expression.replace("/", "//")
    if not _ALLOWED.match(expression):
        raise HeaderError(f"{name}: cannot read {text!r}")
    return expression


def parse(path):
    """Returns {name without prefix: int or function} for one header."""
    lines = []
    pending = ""
    for raw in Path(path).read_text().splitlines():
        line = raw.split("//")[0]
        if line.rstrip().endswith("\\"):
            pending += line.rstrip()[:-1] + " "
            continue
        lines.append(pending + line)
        pending = ""

    values = {}
    for line in lines:
        line = re.sub(r"/\*.*?\*/", "", line)
        match = _DEFINE.match(line)
        if not match or not match.group(1).startswith(PREFIX):
            continue
        name = match.group(1)[len(PREFIX):]
        body = match.group(4).strip()
        if not body:
            continue
        expression = _to_python(body, match.group(1))
        if match.group(2) is None:
            values[name] = int(eval(expression, {"__builtins__": {}}, dict(values)))
        else:
            arguments = [argument.strip() for argument in match.group(3).split(",") if argument.strip()]
            code = f"lambda {', '.join(arguments)}: int({expression})"
            values[name] = eval(code, {"__builtins__": {"int": int}}, dict(values))
    return values


def load(path):
    """Parses a header and checks that it defines every name in REQUIRED."""
    path = Path(path)
    if not path.is_file():
        raise HeaderError(f"register header {path} not found")
    values = parse(path)
    missing = [name for name in REQUIRED if name not in values]
    if missing:
        raise HeaderError(f"{path} lacks {', '.join(PREFIX + name for name in missing)}")
    return values


VALUES = load(HEADER)
globals().update(VALUES)


def __getattr__(name):
    raise AttributeError(f"{PREFIX}{name} is not defined in {HEADER}")


def offset(name):
    """Offset or value of ``name``; raises KeyError naming the header if absent."""
    try:
        return VALUES[name]
    except KeyError:
        raise KeyError(f"{PREFIX}{name} is not defined in {HEADER}") from None
