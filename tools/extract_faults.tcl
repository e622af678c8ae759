# Extraction of a layout that the flow's own extraction refused for its
# shorts or opens (RCX-0577): laypnr keeps the parasitics despite the faults,
# so the timing can still be read, and the faults stay counted in the report
extract_parasitics -ext_model_file $::env(RCX_RULES) -allow_connection_faults
