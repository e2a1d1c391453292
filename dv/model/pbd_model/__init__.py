"""Transaction-level reference model of the Petropolis-BDM burst demodulator."""
