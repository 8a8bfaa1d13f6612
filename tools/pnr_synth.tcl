# Settings of the layout netlist's synthesis, run before the design is linked

# Keep every register as the source stores it, for the equivalence check
set_design_rules -same_polarity

# Leave the reset out of the timing that sizes logic, because it is one
# unbuffered net until the layout builds its tree
set_reset_inputs rst_ni
