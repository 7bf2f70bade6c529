"""The new session's held packet on the first session's entry and key, in the large build."""

import ro_session_entry_reuse


def build():
    return ro_session_entry_reuse.build(name="ro_session_entry_reuse_large", build="large", seed=132)
