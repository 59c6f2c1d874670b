#!/usr/bin/env bash
# usage: syn/syn_part.sh BUILD_DIR [dj_part|dj_shift]
exec "$(dirname "$0")/synth.sh" "${1:?build folder}" "${2:-dj_part}"
