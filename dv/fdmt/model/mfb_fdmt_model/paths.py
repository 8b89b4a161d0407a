"""Path of every trial through the plan, expanded down to channel samples by the row definitions."""


def row_terms(plan, m, s, j):
    """Row j of sub-band s at level m at time t as terms (channel, back, count): the sum over i < count of
    x_channel(t - back - i). A row outside its level's row count reads as zero and has no terms."""
    if j >= plan.rows[m][s]:
        return []
    if m == 0:
        return [(s, 0, j + 1)]
    lower, upper = plan.split(m, s, j)
    return (row_terms(plan, m - 1, 2 * s + 1, lower)
            + [(c, back + lower, count) for c, back, count in row_terms(plan, m - 1, 2 * s, upper)])


def operand_misses(plan):
    """Rows computed with an operand outside its row count in one spectrum's pass through the merge levels."""
    misses = 0
    for m in range(1, plan.levels + 1):
        for s, count in enumerate(plan.rows[m]):
            for j in range(count):
                lower, upper = plan.split(m, s, j)
                misses += lower >= plan.rows[m - 1][2 * s + 1] or upper >= plan.rows[m - 1][2 * s]
    return misses


def trial_path(plan, d):
    """Samples of each channel that trial d sums for band-top time t, as {channel: (first, last)} relative to t."""
    path = {}
    for s in range(plan.subbands):
        terms = row_terms(plan, plan.levels, s, plan.trial_row(s, d))
        offset = plan.trial_offset(s, d)
        for c, back, count in terms:
            assert c not in path, f"channel {c} twice in trial {d}"
            path[c] = (offset - back - count + 1, offset - back)
    return path


def path_terms(path):
    return sum(last - first + 1 for first, last in path.values())
