# Buffering of long wires after placement, for a unit that sets MAX_WIRE_LENGTH (um). The wires
# of its routed nets come out far longer than the placement estimate, so a wire that meets the
# slew limit here can break it after routing.
estimate_parasitics -placement
repair_design -max_wire_length $::env(MAX_WIRE_LENGTH) -slew_margin $::env(SLEW_MARGIN) \
  -cap_margin $::env(CAP_MARGIN)
