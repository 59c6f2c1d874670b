# every macro the RAM wrappers can place, then the behavioural cores behind the kit models
sram_macros=()
if [ -r syn/sram_macros.txt ]; then
  mapfile -t sram_macros < <(sed -e 's/#.*//' -e 's/[[:space:]]//g' -e '/^$/d' syn/sram_macros.txt)
fi
sram_models=(
  "${sram_macros[@]}"
  RM_IHPSG13_2P_core_behavioral_ideal
  RM_IHPSG13_2P_core_behavioral_bm_bist_ideal
  RM_IHPSG13_1P_core_behavioral_bm_bist
)

# kit models of the installed PDK into sram_files, absent ones into sram_missing
find_sram_models() {
  local model
  sram_dir=${PDK_ROOT:-}/ihp-sg13g2/libs.ref/sg13g2_sram/verilog
  sram_files=()
  sram_missing=()
  [ "${#sram_macros[@]}" -gt 0 ] || sram_missing+=("macro list syn/sram_macros.txt")
  for model in "${sram_models[@]}"; do
    if [ -f "$sram_dir/$model.v" ]; then
      sram_files+=("$sram_dir/$model.v")
    else
      sram_missing+=("$model.v")
    fi
  done
}
