rng/eld_rng_drift.v
rng/eld_rng_round_robin.v
rng/eld_rng_lane.v
rng/eld_rng_discovery.v
rng/eld_rng.v
