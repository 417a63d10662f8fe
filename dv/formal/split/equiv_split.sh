#!/bin/bash
# Split equivalence of one unit
# Usage: equiv_split.sh UNIT GOLD_COMMIT GATE_COMMIT OUT_DIR [SETTING ...]
# The gold side is every rtl/UNIT*.v at GOLD_COMMIT, the gate side every
# rtl/UNIT*.v at GATE_COMMIT, or in the working tree if GATE_COMMIT is "-". A setting is "default" or a comma-separated
# list of parameters such as CHANNELS=2,HAS_HST=0. With RAM=model the RAM
# wrapper and its macro models are elaborated on both sides instead of being
# cut out, for a unit whose RAM pins have other names after the split. WITH
# names further files, such as the modules that the unit instantiates, which
# each side reads from its own commit.
set -euo pipefail
unit=${1:?unit}
gold_commit=${2:?gold commit}
gate_commit=${3:?gate commit or -}
out=${4:?output folder}
shift 4
settings=${*:-default}
root=$(git rev-parse --show-toplevel)
cd "$root"

# Take the files of both sides
rm -rf "$out"

# Write the unit's files of one commit into a folder and list them
take() {
  local commit=$1 folder=$2
  if ! git cat-file -e "$commit^{commit}" 2>/dev/null; then
    echo "equiv-split: $unit: commit $commit is not in this clone (a full clone is needed)" >&2
    return 1
  fi
  mkdir -p "$folder"
  for file in $(git ls-tree --name-only "$commit" rtl/ | grep "^rtl/${unit}\(_[a-z_]*\)\?\.v$") ${WITH:-}; do
    git show "$commit:$file" > "$folder/$(basename "$file")"
    printf '%s ' "$folder/$(basename "$file")"
  done
}
gold_files=$(take "$gold_commit" "$out/gold")
if [ "$gate_commit" = - ]; then
  gate_files="$(ls rtl/${unit}.v rtl/${unit}_*.v 2>/dev/null | tr '\n' ' ')${WITH:-}"
else
  gate_files=$(take "$gate_commit" "$out/gate")
fi
echo "equiv-split: $unit: gold $gold_commit: $gold_files"
echo "equiv-split: $unit: gate ${gate_commit/#-/working tree}: $gate_files"

# Elaborate and flatten one side, the RAM wrapper kept as a black box whose
# read data become inputs and whose controls become outputs
elaborate() {
  local side=$1 run=$2 chparams=$3
  shift 3
  if [ "${RAM:-cut}" = model ]; then
    cat > "$run/$side.ys" <<YS
read_verilog -I rtl/include rtl/hl_ram_1r1w.v
read_verilog -I rtl/include $*
hierarchy -check -top $unit $chparams
proc
flatten
memory
opt_clean
rename $unit $side
YS
  else
    cat > "$run/$side.ys" <<YS
read_verilog -lib -I rtl/include rtl/hl_ram_1r1w.v
read_verilog -I rtl/include $*
hierarchy -check -top $unit $chparams
proc
flatten
memory
select -set ram t:*hl_ram_1r1w*
select -set ram_out @ram %co:+[rd_data] w:* %i
select -set ram_in @ram %ci:+[wr_en,wr_addr,wr_data,wr_mask,rd_en,rd_addr] w:* %i
delete @ram
expose -input @ram_out
expose @ram_in
opt_clean
rename $unit $side
YS
  fi
  cat >> "$run/$side.ys" <<YS
tee -q -o $run/$side-wires.txt select -list w:*
write_rtlil $run/$side.il
YS
  yosys -q -l "$run/$side.log" "$run/$side.ys" > /dev/null
}

status=0
for setting in $settings; do
  run=$out/$(echo "$setting" | tr ',=' '__')
  mkdir -p "$run"
  chparams=""
  if [ "$setting" != default ]; then
    for pair in $(echo "$setting" | tr ',' ' '); do
      chparams="$chparams -chparam ${pair%%=*} ${pair#*=}"
    done
  fi
  echo "equiv-split: $unit: $setting: elaborate"
  elaborate gold "$run" "$chparams" $gold_files
  elaborate gate "$run" "$chparams" $gate_files

  # Give the gate's names under the new instances their names before the split
  python3 - "$run" <<'PY'
import pathlib, sys
run = pathlib.Path(sys.argv[1])
def names(side):
    return {line.split("/", 1)[1] for line in (run / f"{side}-wires.txt").read_text().split() if "/" in line}
gold, gate = names("gold"), names("gate")
taken = set(gate)
lines = []
for name in sorted(gate - gold):
    parts = name.split(".")
    for cut in range(1, len(parts)):
        short = ".".join(parts[cut:])
        if short in gold and short not in taken:
            lines.append(f"rename {name} {short}\n")
            taken.add(short)
            break
(run / "renames.ys").write_text("cd gate\n" + "".join(lines) + "cd ..\n")
print(f"equiv-split: {len(lines)} gate names take their names from before the split")
PY

  cat > "$run/equiv.ys" <<YS
read_rtlil $run/gold.il
read_rtlil $run/gate.il
script $run/renames.ys
equiv_make gold gate equiv
hierarchy -top equiv
opt_clean
equiv_simple -seq 5
equiv_induct -seq 5
equiv_status -assert
YS
  if yosys -l "$run/equiv.log" "$run/equiv.ys" > /dev/null 2>&1; then
    proven=$(grep -E "Of those cells [0-9]+ are proven and 0 are unproven" "$run/equiv.log" | tail -1 | sed 's/^ *//')
    if [ -z "$proven" ]; then
      echo "equiv-split: $unit: $setting: FAIL, no proof count in $run/equiv.log"
      status=1
    else
      echo "equiv-split: $unit: $setting: $proven"
      echo "equiv-split: $unit: $setting: PASS"
    fi
  else
    grep -E "unproven|ERROR" "$run/equiv.log" | tail -5 || true
    echo "equiv-split: $unit: $setting: FAIL"
    status=1
  fi
done
exit $status
