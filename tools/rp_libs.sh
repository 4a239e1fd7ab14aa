# =============================================================================
# rp_libs.sh : slow-corner cell and macro libraries
# =============================================================================
# Sourced by the synthesis and equivalence scripts. RAM macros come last,
# because the first library sets the time unit.

rp_lib_dir=${FLOW_HOME:-/opt/orfs/flow}/platforms/asap7/lib/NLDM
[ -d "$rp_lib_dir" ] || { echo "no cell library at $rp_lib_dir"; exit 2; }
RP_MACROS=(fakeram7_2048x39 fakeram7_256x256 fakeram_256x128 fakeram_256x64 fakeram7_64x256
           fakeregfile_128x64 fakeregfile_64x64 fakeregfile_32x46)
rp_libs=("$rp_lib_dir"/asap7sc7p5t_*_RVT_SS_nldm_*.lib*)
for macro in "${RP_MACROS[@]}"; do rp_libs+=("$rp_lib_dir/$macro.lib"); done
rp_lib_args=()
for lib in "${rp_libs[@]}"; do rp_lib_args+=(--lib "$lib"); done
