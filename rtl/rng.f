rng/eld_rng_drift.v
