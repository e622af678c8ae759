# Sourced by the proof scripts: the slow-corner ASAP7 cell libraries, in libs
[ -n "${FLOW_HOME:-}" ] || { echo "FLOW_HOME must name the OpenROAD flow scripts folder"; exit 1; }
lib_dir=$FLOW_HOME/platforms/asap7/lib/NLDM
libs=()
for kind in AO INVBUF OA SIMPLE; do
  libs+=("$(ls "$lib_dir"/asap7sc7p5t_${kind}_RVT_SS_nldm_*.lib* | head -1)")
done
libs+=("$lib_dir/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib")
