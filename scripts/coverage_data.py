# ============================================================================
# coverage_data.py : points of a coverage data file
# ============================================================================
import re

HEADER = "# SystemC::Coverage"
RECORD = re.compile(r"C '(.*)' (\d+)$")


def records(path):
    """Every point of the file as (line number, fields, count, line). A line
    that is neither the header nor a point raises ValueError."""
    with open(path, encoding="latin-1") as handle:
        for number, text in enumerate(handle, 1):
            line = text.rstrip("\n")
            if number == 1 and line.startswith(HEADER):
                continue
            match = RECORD.match(line)
            if not match:
                raise ValueError("%s:%d: line not understood" % (path, number))
            fields = dict(part.split("\x02", 1) for part in match.group(1).split("\x01") if part)
            yield number, fields, int(match.group(2)), text
