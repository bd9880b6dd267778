"""Reference model of the channel estimator."""
