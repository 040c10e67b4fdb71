# SLEW REPAIR
# The hold repair after global routing can leave a small hold buffer on the long address net
# that it shares with a column of register files, past the slew limit, so slew is repaired
# once more before detailed routing.
repair_design -verbose

global_route -start_incremental
detailed_placement
global_route -end_incremental \
  -congestion_report_file $::env(REPORTS_DIR)/congestion_post_slew_repair.rpt
check_placement -verbose

estimate_parasitics -global_routing
report_check_types -max_slew -max_capacitance -violators
write_guides $::env(RESULTS_DIR)/route.guide
