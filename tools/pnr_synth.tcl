# Settings of the layout netlist's synthesis, run before the design is linked

# Keep every register as the source stores it, for the equivalence check
set_design_rules -same_polarity

# Keep registers that are constant from reset or equal to others where the
# variant asks for it (BZT_KEEP_REGISTERS in its config.mk). The equivalence
# check pairs each such register with the source's, where it found no answer
# after they were removed.
if {[info exists ::env(BZT_KEEP_REGISTERS)] && $::env(BZT_KEEP_REGISTERS)} {
  set_keep_registers
}

# Leave the reset out of the timing that sizes logic, because it is one
# unbuffered net until the layout builds its tree
set_reset_inputs rst_ni
