`verilator_config
// Assertions disable on reset, which Verilator reports as a reset used both ways.
lint_off -rule SYNCASYNCNET
