"""Legal delivery of one class stream across cold restarts."""


def legal_delivery(offered: list, delivered: list, first_unstarted: list = None,
                   restarts: int = 1) -> tuple:
    """Decide whether the cells delivered at an egress may follow from those offered.

    offered is the list of cells (bytes) taken at the far ingress, in order. delivered is a
    list of (bytes, tuser) in delivery order. Each cold restart may cut the open cell short
    (a strict prefix, closed with tuser set) and may lose cells, after which delivery resumes
    at a later cell. first_unstarted, when known, gives for each restart the index of the first
    cell the sender had not started, and the stream must resume exactly there.
    Returns (True, "") or (False, reason).
    """
    position = 0
    jumps = 0
    must_jump = False
    for number, (cell, tuser) in enumerate(delivered):
        cell = bytes(cell)
        if must_jump or (position < len(offered) and cell != offered[position] and not tuser):
            if jumps >= restarts:
                return False, f"cell {number} does not follow cell {position - 1} of the stream"
            if first_unstarted is not None:
                target = first_unstarted[jumps]
                if target < position:
                    return False, f"restart {jumps} resumes at cell {target}, already passed"
                candidates = [target]
            else:
                candidates = [index for index in range(position, len(offered))
                              if offered[index] == cell
                              or (tuser and offered[index].startswith(cell))]
            if not candidates:
                return False, f"cell {number} is not in the stream after cell {position - 1}"
            position = candidates[0]
            jumps += 1
            must_jump = False
        if position >= len(offered):
            return False, f"cell {number} delivered beyond the offered stream"
        expected = offered[position]
        if tuser:
            if not (len(cell) < len(expected) and expected.startswith(cell)):
                return False, f"cut cell {number} is not a strict prefix of cell {position}"
            if jumps >= restarts:
                return False, f"cut cell {number} without a restart left"
            must_jump = True
        elif cell != expected:
            return False, f"cell {number} differs from cell {position}"
        position += 1
    return True, ""
