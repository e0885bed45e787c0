# Ordering rules of one domain

from .tlp import CLS_P, CLS_NP, CLS_CPL


def may_pass(later, earlier):
    """True when the later TLP of a domain may leave before the earlier one."""
    if earlier.cls == CLS_P:
        if later.cls == CLS_P:
            return later.ro or (later.ido and later.order_id != earlier.order_id)
        if later.cls == CLS_CPL:
            return later.ro
        return False
    if later.cls == CLS_P:
        return True
    # Non-posted and completions keep order within their own class only
    return later.cls != earlier.cls
