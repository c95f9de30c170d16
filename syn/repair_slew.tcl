# Design rules repaired again after timing repair
# Hold buffers added after global routing left slews of up to 418 ps against the 320 ps limit on
# the frame unit, so we run the design-rule repair once more on global-route parasitics and
# legalize. The hold margin of config.mk covers what the new buffers take from hold.

global_route -start_incremental
repair_design -slew_margin $::env(SLEW_MARGIN) -cap_margin $::env(CAP_MARGIN)
detailed_placement
global_route -end_incremental
estimate_parasitics -global_routing
