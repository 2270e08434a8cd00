#!/bin/sh
# prints the sources of one unit (or of mxu_top) as absolute paths, packages first
set -e
root=$(cd "$(dirname "$0")/.." && pwd)
unit=${1:-mxu_top}

expand() {
  while read -r line; do
    case "$line" in
      '' | //* | +incdir*) ;;
      -f\ *) expand < "$root/${line#-f }" ;;
      *) echo "$root/$line" ;;
    esac
  done
}

list=$(case "$unit" in
  mxu_top) expand < "$root/rtl/mxu.f" ;;
  *)
    case "$unit" in
      mxu_lane | mxu_combine | mxu_math_array | mxu_fwd_sel*) dir=math ;;
      *) dir=${unit#mxu_} ;;
    esac
    # a submodule such as mxu_pack_conv takes the sources of its unit
    if [ ! -f "$root/rtl/$dir/$dir.f" ]; then
      dir=${dir%%_*}
    fi
    for file in "$root"/rtl/pkg/*.sv "$root"/rtl/common/*.sv; do
      echo "$file"
    done
    expand < "$root/rtl/$dir/$dir.f"
    # a layout wrapper comes last, after the module it wraps
    if [ -f "$root/syn/layout/$unit.sv" ]; then
      echo "$root/syn/layout/$unit.sv"
    fi
    ;;
esac)
echo "$list" | awk '!seen[$0]++'
