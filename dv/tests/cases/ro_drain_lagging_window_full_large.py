"""The lagging old-session start of the small build's case on the large build."""

import ro_drain_lagging_window_full


def build():
    return ro_drain_lagging_window_full.build(name="ro_drain_lagging_window_full_large", build="large",
                                              seed=92)
