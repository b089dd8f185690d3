"""Reference model and stimulus of the Tundra-CE channel estimator."""
