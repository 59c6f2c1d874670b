# every macro the RAM wrappers can place, with the behavioural cores behind them
sram_models=(
  RM_IHPSG13_2P_64x32_c2
  RM_IHPSG13_2P_256x32_c2_bm_bist
  RM_IHPSG13_2P_512x32_c2_bm_bist
  RM_IHPSG13_2P_1024x32_c2_bm_bist
  RM_IHPSG13_2P_core_behavioral_ideal
  RM_IHPSG13_2P_core_behavioral_bm_bist_ideal
  RM_IHPSG13_1P_64x64_c2_bm_bist
  RM_IHPSG13_1P_256x64_c2_bm_bist
  RM_IHPSG13_1P_512x64_c2_bm_bist
  RM_IHPSG13_1P_1024x64_c2_bm_bist
  RM_IHPSG13_1P_core_behavioral_bm_bist
)

# kit models of the installed PDK into sram_files, absent ones into sram_missing
find_sram_models() {
  local model
  sram_dir=${PDK_ROOT:-}/ihp-sg13g2/libs.ref/sg13g2_sram/verilog
  sram_files=()
  sram_missing=()
  for model in "${sram_models[@]}"; do
    if [ -f "$sram_dir/$model.v" ]; then
      sram_files+=("$sram_dir/$model.v")
    else
      sram_missing+=("$model.v")
    fi
  done
}
