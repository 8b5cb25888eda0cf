# ASAP7 slow-corner libraries of synthesis and the equivalence checks, sourced by the tool scripts
# Standard cells first, since the first library sets the units, then the macros
lib_dir=$FLOW_HOME/platforms/asap7/lib/NLDM
[ -d "$lib_dir" ] || { echo "$(basename "$0" .sh): ASAP7 libraries not found in $lib_dir"; exit 1; }
lib_files=()
for name in AO_RVT_SS_nldm_211120.lib.gz INVBUF_RVT_SS_nldm_220122.lib.gz OA_RVT_SS_nldm_211120.lib.gz \
  SEQ_RVT_SS_nldm_220123.lib SIMPLE_RVT_SS_nldm_211120.lib.gz; do
  lib_files+=("$lib_dir/asap7sc7p5t_$name")
done
for macro in fakeram7_64x256 fakeram_256x128 fakeram_256x64 fakeregfile_64x64 fakeregfile_32x46 \
  fakeregfile_128x64; do
  lib_files+=("$lib_dir/$macro.lib")
done
