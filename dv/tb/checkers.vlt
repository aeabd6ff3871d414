`verilator_config

// checker bookkeeping mixes loop integers with bus-wide counters; the design files stay strict
lint_off -rule WIDTHEXPAND -file "*/sva/*_sva.sv"
lint_off -rule WIDTHTRUNC -file "*/sva/*_sva.sv"
