# HOLD BEFORE PLACEMENT
# make synth checks hold at floorplan with ideal clocks. Register-file
# write pins loaded straight from a flop or an input then miss by a few ps
# at BC, because the macro wants more hold than a flop's clock to Q, so hold
# is repaired here as well as after clock tree synthesis.
repair_timing_helper -hold
