#!/usr/bin/env bash
# Equivalence of a unit's routed netlist to its RTL: BUILD UNIT NETLIST OUT_DIR [NAME=VALUE..]
# EQUIV_BUDGET (seconds, 3000) and EQUIV_THREADS (1) size the search. EQUIV_UNSET_REGISTERS names
# the checker's unset_registers setting, such as chosen_after_reset, and is left out of the job
# when empty, so the checker's default (fixed) holds. EQUIV_STAGES names the folder of stages
# that synthesis of the unit alone wrote (SYNTH_STAGES), which the job then takes as hints.
# EQUIV_BLACKBOXES names the unit's hardened blocks, which stay black boxes on both sides as the
# macros do.
set -euo pipefail
build=$1 unit=$2 netlist=$3 out=$4
shift 4

lib_dir=$FLOW_HOME/platforms/asap7/lib/NLDM
libs=$(ls "$lib_dir"/asap7sc7p5t_*_RVT_SS_nldm_2*.lib* | sed "s/.*/'&'/" | paste -sd,)
macros=$(sed -n 's|.*/\(fake[a-z0-9]*_[0-9x]*\)\.sv$|\1|p' rtl/macros_sim.f)
boxes="$macros ${EQUIV_BLACKBOXES:-}"
sources=$(grep -v '^//' rtl/macros_sim.f; sed -n 's|^-f ||p' "rtl/tme_$build.f" | xargs -r grep -hv '^//'
  grep -v -e '^//' -e '^-f ' "rtl/tme_$build.f")

# The checker refuses inputs in its own folder, so they go one folder below
rm -rf "$out" && mkdir -p "$out/in"
params=()
for param in "$@"; do params+=(-G "$param"); done
gatesyn ref --top "$unit" $(printf -- '--blackbox %s ' $boxes) "${params[@]}" \
  --findings "$out/in/findings.txt" -o "$out/in/ref.v" $sources
cp "$netlist" "$out/in/net.v"

# Stages are copied, not linked, since the checker refuses a path through a symbolic link
if [[ -n ${EQUIV_STAGES:-} ]]; then
  awk -v unit="$unit" '$1 == "stage" && $4 != unit { bad = 1 } END { exit bad }' \
    "$EQUIV_STAGES/ladder.txt" || { echo "$EQUIV_STAGES: stages of a top other than $unit" >&2; exit 1; }
  cp -r "$EQUIV_STAGES" "$out/in/stages"

  # The stages name the macros without defining them, and the checker leaves out a ladder with
  # an undefined module, so each stage gets the macros' black boxes of the reference. Large
  # stages come packed in one gzip member, and the checker reads no second member and takes the
  # header's time field as the unpacked length. Their boxes go inside the member, and that
  # field grows by the length of the boxes.
  # A stage already declares the boxes that synthesis kept (SYNTH_BLACKBOXES), such as the
  # hardened blocks of tme_fme, and the checker also leaves out a ladder with a module defined
  # twice, so a stage gets only the boxes that it lacks.
  for stage in $(awk '$1 == "stage" { print $3 }' "$out/in/stages/ladder.txt"); do
    file=$out/in/stages/$stage
    boxes=$out/in/stage_boxes.v
    { gzip -dc "$file" 2> /dev/null || cat "$file"; } | awk '
      NR == FNR { if ($1 == "module") { name = $2; sub(/\(.*/, "", name); defined[name] = 1 }; next }
      /^\(\*/ { held = held $0 "\n"; next }
      $1 == "module" { name = $2; sub(/\(.*/, "", name); skip = name in defined; if (!skip) printf "%s", held; held = "" }
      !skip { print }
      $1 == "endmodule" { skip = 0 }' - "$out/in/ref.v.boxes" > "$boxes"
    if gzip -t "$file" 2> /dev/null; then
      python3 - "$file" "$boxes" <<'PACK'
import struct, sys, zlib

path, boxes = sys.argv[1:]
raw = open(path, "rb").read()
flags, start = raw[3], 10
if flags & 4:
    start += 2 + struct.unpack("<H", raw[start:start + 2])[0]
for bit in (8, 16):
    if flags & bit:
        start = raw.index(b"\0", start) + 1
extra = open(boxes, "rb").read()
text = zlib.decompressobj(-15).decompress(raw[start:]) + extra
packer = zlib.compressobj(6, zlib.DEFLATED, -15)
body = packer.compress(text) + packer.flush()
trailer = struct.pack("<II", zlib.crc32(text), len(text) & 0xFFFFFFFF)
header = raw[:4] + struct.pack("<I", struct.unpack("<I", raw[4:8])[0] + len(extra)) + raw[8:start]
open(path, "wb").write(header + body + trailer)
PACK
    else
      cat "$boxes" >> "$file"
    fi
  done
  rm -f "$out/in/stage_boxes.v"
fi

cat > "$out/job.yaml" <<JOB
input_paths:
  - ['in/ref.v', 'in/ref.v.boxes']
  - ['in/net.v', 'in/ref.v.boxes']
verilog_design1_top: '$unit'
verilog_design2_top: '$unit'
liberty_files: [$libs]
mode: replace
golden_x: free
coarse_cells: true
clock: ['clk_i']
reset: {rst_ni: 0}
reset_cycles: 2
budget_wall_s: ${EQUIV_BUDGET:-3000}
threads: ${EQUIV_THREADS:-1}
report_json: 'report.json'
log_file: 'eqcheck.log'
JOB
if [[ -n ${EQUIV_UNSET_REGISTERS:-} ]]; then
  echo "unset_registers: $EQUIV_UNSET_REGISTERS" >> "$out/job.yaml"
fi
if [[ -n ${EQUIV_STAGES:-} ]]; then
  echo "hints: ['in/stages']" >> "$out/job.yaml"
fi
cd "$(realpath "$out")"
eqcheck --config job.yaml
