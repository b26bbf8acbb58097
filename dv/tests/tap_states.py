# =============================================================================
# tap_states.py
# IEEE 1149.1 controller states and a walk over every transition
# =============================================================================

NEXT = {
    "TLR": ("RTI", "TLR"),
    "RTI": ("RTI", "SEL_DR"),
    "SEL_DR": ("CAP_DR", "SEL_IR"),
    "CAP_DR": ("SHIFT_DR", "EXIT1_DR"),
    "SHIFT_DR": ("SHIFT_DR", "EXIT1_DR"),
    "EXIT1_DR": ("PAUSE_DR", "UPD_DR"),
    "PAUSE_DR": ("PAUSE_DR", "EXIT2_DR"),
    "EXIT2_DR": ("SHIFT_DR", "UPD_DR"),
    "UPD_DR": ("RTI", "SEL_DR"),
    "SEL_IR": ("CAP_IR", "TLR"),
    "CAP_IR": ("SHIFT_IR", "EXIT1_IR"),
    "SHIFT_IR": ("SHIFT_IR", "EXIT1_IR"),
    "EXIT1_IR": ("PAUSE_IR", "UPD_IR"),
    "PAUSE_IR": ("PAUSE_IR", "EXIT2_IR"),
    "EXIT2_IR": ("SHIFT_IR", "UPD_IR"),
    "UPD_IR": ("RTI", "SEL_DR"),
}


def covering_walk(start="TLR"):
    """TMS values that take every one of the 32 transitions at least once."""
    todo = {(state, tms) for state in NEXT for tms in (0, 1)}
    state = start
    walk = []
    while todo:
        paths = {state: []}
        frontier = [state]
        found = None
        while frontier and found is None:
            following = []
            for here in frontier:
                for tms in (0, 1):
                    if (here, tms) in todo:
                        found = paths[here] + [tms]
                        break
                    there = NEXT[here][tms]
                    if there not in paths:
                        paths[there] = paths[here] + [tms]
                        following.append(there)
                if found is not None:
                    break
            frontier = following
        for tms in found:
            todo.discard((state, tms))
            walk.append(tms)
            state = NEXT[state][tms]
    return walk, state
