#!/usr/bin/env bash
# usage: dv/mutants/run.sh [--check | --wrong] [--units "UNIT ..." | --ci] [--rows "ID ..."] [OUT]
# OUT defaults to build/mutants. --check copies the tree and finds every row's
# line, but changes, builds and runs nothing. --wrong applies the wrong text of
# each row with a proof and runs only the proof, which must fail. --units runs
# the rows of the named units only, and --ci those of CI_UNITS. --rows keeps
# only the rows named.
set -u
# the copies are built by their own make, not by the one that called this script
unset MAKEFLAGS MFLAGS MAKELEVEL

# units whose share of the table runs in CI: their own tests pass
CI_UNITS="timebase regs ddc derot golay unwrap dma refpath pair phase laser"

check=0
wrong=0
units=""
ids=""
while [ $# -gt 0 ]; do
  case $1 in
    --check) check=1 ;;
    --units) units=$2; shift ;;
    --ci) units=$CI_UNITS ;;
    --rows) ids=$2; shift ;;
    --wrong) wrong=1 ;;
    -*) echo "unknown option $1" >&2; exit 2 ;;
    *) break ;;
  esac
  shift
done
out=${1:-build/mutants}
for unit in $units; do
  [ -f "dv/unit/$unit/test.mk" ] || { echo "no unit $unit" >&2; exit 2; }
done
table=dv/mutants/mutants.tsv
jobs=${JOBS:-4}
# the case template stops a run after 900 s; such a run is a time-out, not a kill
limit=900

# rows of the table, of the selected units and rows only when there is a selection
rows() {
  grep -v -e '^#' -e '^id	' "$table" |
    awk -F'\t' -v units=" $units " 'units == "  " || index(units, " " $7 " ")' |
    awk -F'\t' -v ids=" $ids " 'ids == "  " || index(ids, " " $1 " ")' |
    awk -F'\t' -v wrong="$wrong" 'NR == FNR { proved[$1] = 1; next } wrong == 0 || proved[$1]' dv/mutants/proofs.tsv -
}

# line of FILE that holds OLD, by its code without comment and indentation;
# a text found more than once must sit at the hinted LINE
locate() {
  OLD=$3 awk -v hint="$2" '
    { code = $0; sub(/\/\/.*/, "", code); gsub(/^[ \t]+|[ \t]+$/, "", code) }
    code == ENVIRON["OLD"] { found++; at = NR; if (NR == hint) hinted = NR }
    END { if (found == 1) print at; else if (hinted) print hinted }' "$1"
}

copy_tree() {
  rm -rf "$1"
  mkdir -p "$1"
  cp -r rtl dv formal tools Makefile "$1"/
}

# binary of a case, from its sim_case line: build/<build>/V<top>
case_binary() {
  grep -h "sim_case,$1," dv/*/test.mk dv/unit/*/test.mk |
    awk -F, '{ gsub(/ /, ""); print "build/" $3 "/V" $4 }'
}

# cases that the selected rows of a unit name; the unit's own tests run in CI
row_cases() {
  rows | awk -F'\t' -v unit="$1" '$7 == unit { print $8 }' | sort -u
}

# true when slang takes the design of both variants
slang_accepts() {
  local variant
  for variant in VARIANT_D VARIANT_S; do
    "${SLANG:-slang}" -q --threads 1 --top mth_top -f rtl/mth.f -f rtl/macros.f -G VARIANT=mth_pkg::$variant || return 1
  done
}

# every proof of a row at once; true when each one is proved equivalent
prove() {
  local dir=$1 proof equivalent=1
  shift
  for proof in "$@"; do
    make -C "$dir" BUILD=build MUTANT_PROOF="$proof" mutant-proof > "$dir/proof_$proof.log" 2>&1 &
  done
  wait
  for proof in "$@"; do
    [ "$(cat "$dir/build/proofs/$proof/result" 2>/dev/null)" = equivalent ] || equivalent=0
  done
  [ $equivalent = 1 ]
}

mutant() {
  local id=$1 file=$2 line=$3 old=$4 new=$5 test=$6
  local dir=$out/$id at binary start elapsed result proofs proof
  copy_tree "$dir"
  at=$(locate "$dir/$file" "$line" "$old")
  binary=$(case_binary "$test")
  echo "$at" > "$dir/at"
  if [ -z "$at" ]; then
    echo "line gone" > "$dir/status"
    return
  fi
  if [ -z "$binary" ]; then
    echo "unknown test" > "$dir/status"
    return
  fi
  if [ "$check" = 1 ]; then
    echo "line found" > "$dir/status"
    return
  fi

  # a survivor with an equivalence proof in dv/mutants/proofs.tsv is proved on
  # the unit with and without the change
  proofs=$(awk -F'\t' -v id="$id" '$1 == id { print $2 }' dv/mutants/proofs.tsv)
  [ -z "$proofs" ] || cp -r "$dir/rtl" "$dir/gold"
  if [ "$wrong" = 1 ]; then
    new=$(awk -F'\t' -v id="$id" '$1 == id { print $7; exit }' dv/mutants/proofs.tsv)
  fi

  NEW=$new awk -v at="$at" 'NR == at { match($0, /^[ \t]*/); $0 = substr($0, 1, RLENGTH) ENVIRON["NEW"] } { print }' \
    "$dir/$file" > "$dir/mutated.sv"
  mv "$dir/mutated.sv" "$dir/$file"

  # a change that slang refuses in either shipped build does not build
  if [ "$wrong" = 0 ] && ! (cd "$dir" && slang_accepts) > "$dir/slang.log" 2>&1; then
    echo "no-build, refused by slang" > "$dir/status"
    return
  fi

  if [ "$wrong" = 1 ]; then
    prove "$dir" $proofs
    echo "proof fails as it should" > "$dir/status"
    for proof in $proofs; do
      [ "$(cat "$dir/build/proofs/$proof/result" 2>/dev/null)" = "not equivalent" ] ||
        echo "proof cannot fail" > "$dir/status"
    done
    return
  fi
  # the unchanged model of the base run, so that only the changed RTL is
  # built again and the harness objects are kept
  if [ -d "$out/base/$(dirname "$binary")" ]; then
    mkdir -p "$dir/build"
    cp -a "$out/base/$(dirname "$binary")" "$dir/build/"
  fi
  if ! make -C "$dir" BUILD=build "$binary" > "$dir/make.log" 2>&1; then
    echo "no-build" > "$dir/status"
    return
  fi
  start=$(date +%s)
  make -C "$dir" BUILD=build "build/results/$test" >> "$dir/make.log" 2>&1
  elapsed=$(($(date +%s) - start))
  result=$(cat "$dir/build/results/$test" 2>/dev/null)
  rm -rf "$dir/$(dirname "$binary")"
  if [ "$result" = pass ] && [ -n "$proofs" ]; then
    if prove "$dir" $proofs; then
      echo "equivalent" > "$dir/status"
    else
      echo "survived, no proof" > "$dir/status"
    fi
  elif [ "$result" = pass ]; then
    echo "survived" > "$dir/status"
  elif [ "$elapsed" -ge "$limit" ]; then
    echo "time-out" > "$dir/status"
  elif [ "$result" = fail ]; then
    echo "killed" > "$dir/status"
  else
    echo "no result" > "$dir/status"
  fi
}
export -f mutant prove locate copy_tree case_binary slang_accepts
export out check wrong limit

for id in $(rows | cut -f1); do
  rm -f "$out/$id/status" "$out/$id/at"
done

# units whose named cases pass on the unchanged tree
passing=" "
if [ "$check" = 0 ] && [ "$wrong" = 0 ]; then
  copy_tree "$out/base"
  cases=$(rows | cut -f7 | sort -u | while read -r unit; do row_cases "$unit"; done)
  make -C "$out/base" BUILD=build -k -j "$jobs" $(printf 'build/results/%s ' $cases) > "$out/base/make.log" 2>&1
  for unit in $(rows | cut -f7 | sort -u); do
    failed=0
    for test in $(row_cases "$unit"); do
      [ "$(cat "$out/base/build/results/$test" 2>/dev/null)" = pass ] || failed=1
    done
    [ $failed = 1 ] || passing="$passing$unit "
  done
  echo "units whose named cases pass:$passing"
fi

rows | while IFS=$'\t' read -r id file line class old new unit test waiver; do
  if [ "$check" = 1 ] || [ "$wrong" = 1 ] || [[ "$passing" == *" $unit "* ]]; then
    printf '%s\0%s\0%s\0%s\0%s\0%s\0' "$id" "$file" "$line" "$old" "$new" "$test"
  fi
done | xargs -0 -n 6 -P "$jobs" bash -c 'mutant "$@"' mutant

# summary; a survivor or time-out of a passing unit fails the run unless waived,
# and so does a row that cannot run
bad=0
declare -A count
while IFS=$'\t' read -r id file line class old new unit test waiver; do
  status=$(cat "$out/$id/status" 2>/dev/null || echo "not run, unit tests not passing")
  at=$(cat "$out/$id/at" 2>/dev/null)
  count[$status]=$((${count[$status]:-0} + 1))
  note=""
  if [ "$status" = survived ] || [ "$status" = "survived, no proof" ] || [ "$status" = time-out ]; then
    if [ -n "$waiver" ]; then
      note=" (waived: $waiver)"
    else
      bad=$((bad + 1))
    fi
  elif [ "$status" = "unknown test" ] || [ "$status" = "no result" ] || [ "$status" = "proof cannot fail" ]; then
    bad=$((bad + 1))
  elif [ -n "$units" ] && [ ! -f "$out/$id/status" ]; then
    # a unit picked by name must have passing tests
    bad=$((bad + 1))
  fi
  printf '%-4s %-9s %-28s %-24s %s%s\n' "$id" "$class" "$file:${at:-$line}" "$test" "$status" "$note"
done < <(rows)
if [ "$(units="" ids="" rows | awk -F'\t' '$9 != ""' | wc -l)" -gt 2 ]; then
  echo "more than two waivers in $table"
  bad=$((bad + 1))
fi
summary=""
for status in "${!count[@]}"; do
  summary="$summary, ${count[$status]} $status"
done
echo "mutants: $(rows | wc -l) rows${summary}, $bad failing"
[ $bad -eq 0 ]
