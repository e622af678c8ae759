# Hook after the router (POST_DETAIL_ROUTE_TCL): laypnr's finish_route mends
# the markers the router left, and the router's report is written again from
# a fresh check, so the count it holds is the one that remains
set markers_left [finish_route]
puts "finish_route: $markers_left markers left"
drt::check_drc -output_file $::env(REPORTS_DIR)/5_route_drc.rpt
