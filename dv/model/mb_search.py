import itertools

COLUMNS = 38


def row_faults(words, covered_rows=(), covered_columns=()):
    """Failing bits of each row that the given rows and columns leave open."""
    skip = 0
    for column in covered_columns:
        skip |= 1 << column
    faults = {}
    for row, bits in words:
        open_bits = bits & ~skip
        if open_bits and row not in covered_rows:
            faults[row] = faults.get(row, 0) | open_bits
    return faults


def search(words, free_rows=2, free_columns=2, covered_rows=(), covered_columns=()):
    """Cheapest choice of at most free_rows rows and free_columns columns that covers every open
    failing bit, as (rows, columns), or None when there is none.

    Every choice of failing columns is tried, and the rows still failing under it are the rows the
    repair must take. A row or column without an open failing bit is never needed, so leaving it
    out loses no repair.
    """
    faults = row_faults(words, covered_rows, covered_columns)
    rows_of = {}
    for row, bits in faults.items():
        rows_of.setdefault(bits, []).append(row)
    union = 0
    for bits in rows_of:
        union |= bits
    failing_columns = [column for column in range(COLUMNS) if union >> column & 1]
    best = None
    for count in range(min(free_columns, len(failing_columns)) + 1):
        for columns in itertools.combinations(failing_columns, count):
            mask = 0
            for column in columns:
                mask |= 1 << column
            rows = []
            for bits, same in rows_of.items():
                if bits & ~mask:
                    rows += same
                    if len(rows) > free_rows:
                        break
            if len(rows) > free_rows:
                continue
            if best is None or len(rows) + count < len(best[0]) + len(best[1]):
                best = (tuple(sorted(rows)), columns)
    return best


def repair_exists(words, free_rows=2, free_columns=2, covered_rows=(), covered_columns=()):
    return search(words, free_rows, free_columns, covered_rows, covered_columns) is not None


def covers(words, rows, columns):
    """Every failing bit lies in one of the rows or columns."""
    return not row_faults(words, rows, columns)
