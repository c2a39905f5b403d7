#!/usr/bin/env bash
# Planted-fault draw and run
#
# Usage:
#   scripts/mutants.sh draw UNIT COUNT TEST FILE...   add COUNT rows for FILEs
#                                                     (FILE:FIRST-LAST keeps to a line range)
#   scripts/mutants.sh run [OUTDIR]                   run every row on a copy
#   scripts/mutants.sh one ID [OUTDIR]                run one row on a copy
#   scripts/mutants.sh summary [OUTDIR]               total the verdicts of the rows
set -uo pipefail

table=dv/mutants/mutants.tsv
operators=(
  ' == | != '
  ' != | == '
  ' && | || '
  ' || | && '
  ' & | | '
  ' | | & '
  ' < | <= '
  ' > | >= '
  "1'b1|1'b0"
  "1'b0|1'b1"
  'if (!|if ('
  ' + 1| + 2'
  ' - 1| - 2'
)
control_words='if \(|case|state|_st|valid|ready|count|busy|full|empty|hold|stall|go\b|done|last'

# Replace the first operator that applies to a line
mutate_line() {
  local text=$1 entry from to
  for entry in "${operators[@]}"; do
    from=${entry%%|*}
    to=${entry#*|}
    # keep the split unambiguous for operators that contain a bar
    case $entry in
      ' || | && ') from=' || '; to=' && ' ;;
      ' | | & ') from=' | '; to=' & ' ;;
      ' & | | ') from=' & '; to=' | ' ;;
    esac
    if [[ $text == *"$from"* ]]; then
      printf '%s' "${text/"$from"/"$to"}"
      return 0
    fi
  done
  return 1
}

draw() {
  local unit=$1 count=$2 test=$3
  shift 3
  local half=$(( (count + 1) / 2 ))
  local next
  mkdir -p "$(dirname "$table")"
  if [ ! -f "$table" ]; then
    printf '# Deliberate test bugs: each row plants one fault in a copy of the RTL, never in the product.\n' > "$table"
    printf 'id\tunit\tfile\tline\tclass\ttest\told\tnew\n' >> "$table"
  fi
  next=$(grep -o '^m[0-9]*' "$table" | tr -d m | sort -n | tail -1)
  next=$((10#${next:-0}))

  # List candidate lines of logic
  local cand
  cand=$(mktemp)
  for spec in "$@"; do
    local file=${spec%%:*} range=${spec#*:}
    [[ $spec == *:* ]] || range=1-999999
    grep -n -E " == | != | && | \|\| | & | \| | < | > |1'b[01]|if \(!| \+ 1| - 1" "$file" |
      grep -v -E '^[0-9]+:\s*(//|input|output|localparam|parameter|wire|reg|`)' |
      awk -F: -v first="${range%-*}" -v last="${range#*-}" '$1 >= first + 0 && $1 <= last + 0' |
      sed "s|^|$file:|"
  done > "$cand"

  # Draw half from control logic and half from data logic
  local pick
  pick=$( { grep -E "$control_words" "$cand" | shuf -n "$half" --random-source=<(yes "$unit-control");
            grep -v -E "$control_words" "$cand" | shuf -n $((count - half)) --random-source=<(yes "$unit-data"); } )
  while IFS= read -r row; do
    [ -n "$row" ] || continue
    local file=${row%%:*}
    local rest=${row#*:}
    local line=${rest%%:*}
    local text=${rest#*:}
    local class=data
    if grep -q -E "$control_words" <<< "$text"; then class=control; fi
    local new
    new=$(mutate_line "$text") || continue
    next=$((next + 1))
    printf 'm%02d\t%s\t%s\t%s\t%s\t%s\t%s\t%s\n' "$next" "$unit" "$file" "$line" "$class" "$test" "$text" "$new" >> "$table"
    echo "mutants: drew m$(printf %02d $next) $file:$line ($class)"
  done <<< "$pick"
  rm -f "$cand"
}

run_one() {
  local id=$1 file=$2 line=$3 test=$4 old=$5 new=$6 out=$7
  local dir=$out/$id
  rm -rf "$dir" "$out/$id.result" "$out/$id.log"
  mkdir -p "$dir"
  echo "mutants: $id started ($test, $file:$line)"
  local start=$SECONDS
  cp -r Makefile rtl dv model scripts syn "$dir"/
  [ -d include ] && cp -r include "$dir"/

  # Share the Python environment, so that a test never falls back to another Python
  if [ -n "${MUTANT_VENV:-}" ] && [ -f "$MUTANT_VENV/.done" ]; then
    mkdir -p "$dir/build" && ln -s "$MUTANT_VENV" "$dir/build/venv"
  fi

  # Apply the fault to the copy
  local current
  current=$(sed -n "${line}p" "$dir/$file")
  if [ "$current" != "$old" ]; then
    echo "mutants: $id line gone ($file:$line)"
    echo gone > "$out/$id.result"
    rm -rf "$dir"
    return
  fi
  NEW="$new" LINE="$line" awk 'NR == ENVIRON["LINE"] { print ENVIRON["NEW"]; next } { print }' \
    "$dir/$file" > "$dir/$file.tmp" && mv "$dir/$file.tmp" "$dir/$file"

  # Run the catching test against the copy. The test is a make target with
  # optional variables, such as tb-run TEST=smoke SEED=1.
  local words status=0 TIMEFORMAT='%0U s user and %0S s system CPU'
  read -r -a words <<< "$test"
  { time timeout 2400 make -C "$dir" "${words[@]}" BUILD=build > "$dir/log" 2>&1; } 2> "$dir/cpu" || status=$?
  if [ $status -eq 0 ]; then
    echo survived > "$dir/result"
  elif [ $status -eq 124 ]; then
    echo timeout > "$dir/result"
  elif grep -q -E '%Error: Exiting due to|error: .* failed to build|ModuleNotFoundError|No module named' "$dir/log"; then
    echo no-build > "$dir/result"
  else
    echo killed > "$dir/result"
  fi

  # Take a recorded eqy proof in place of a kill, with the original file as gold
  if [ "$(cat "$dir/result")" = survived ] && [ -f "dv/mutants/$id.eqy" ]; then
    mkdir -p "$dir/gold" && cp "$file" "$dir/gold/"
    if (cd "$dir" && timeout 1800 eqy -j 2 -f -d eqy "dv/mutants/$id.eqy") >> "$dir/log" 2>&1; then
      echo equivalent > "$dir/result"
    fi
  fi
  echo "mutants: $id $(cat "$dir/result") in $((SECONDS - start)) s, test $(cat "$dir/cpu") ($test, $file:$line)"

  # Keep the verdict and the log, and drop the copy and its build
  mv "$dir/log" "$out/$id.log"
  mv "$dir/result" "$out/$id.result"
  rm -rf "$dir"
}

rows() {
  grep '^m[0-9]' "$table" | grep -E "^(${MUTANT_ONLY:-m[0-9]+})\s"
}

one() {
  local id=$1 out=${2:-build/mutants}
  local row
  mkdir -p "$out"
  row=$(rows | grep -E "^$id\s") || { echo "mutants: no row $id"; exit 1; }
  IFS=$'\t' read -r id unit file line class test old new <<< "$row"
  run_one "$id" "$file" "$line" "$test" "$old" "$new" "$out"
}

run() {
  local out=${1:-build/mutants}
  local jobs=${MUTANT_JOBS:-$(nproc)}
  mkdir -p "$out"
  [ -f "$table" ] || { echo "mutants: no table"; echo "mutants: 0 passed, 1 failed"; exit 1; }

  export -f run_one
  rows |
    while IFS=$'\t' read -r id unit file line class test old new; do
      printf '%s\0%s\0%s\0%s\0%s\0%s\0%s\0' "$id" "$file" "$line" "$test" "$old" "$new" "$out"
    done | xargs -0 -n 7 -P "$jobs" bash -c 'run_one "$@"' _
  summary "$out"
}

summary() {
  local out=${1:-build/mutants}
  [ -f "$table" ] || { echo "mutants: no table"; echo "mutants: 0 passed, 1 failed"; exit 1; }
  local killed=0 equivalent=0 survived=0 other=0 waived=0
  while IFS=$'\t' read -r id unit file line class test old new; do
    local result
    result=$(cat "$out/$id.result" 2>/dev/null || echo missing)
    case $result in
      killed) killed=$((killed + 1)) ;;
      equivalent) equivalent=$((equivalent + 1)) ;;
      survived)
        if grep -q -E "^$id\s" dv/mutants/waivers.tsv 2>/dev/null; then
          waived=$((waived + 1))
          echo "mutants: $id survived, waived"
        else
          survived=$((survived + 1))
          echo "mutants: $id SURVIVED ($test, $file:$line)"
        fi ;;
      *) other=$((other + 1)); echo "mutants: $id $result" ;;
    esac
  done < <(rows)

  echo "mutants: $killed killed, $equivalent proved equivalent, $survived survived, $waived waived, $other not run to a verdict"
  echo "mutants: $((killed + equivalent + waived)) passed, $((survived + other)) failed"
  [ $((survived + other)) -eq 0 ]
}

case ${1:-} in
  draw) shift; draw "$@" ;;
  run) shift; run "$@" ;;
  one) shift; one "$@" ;;
  summary) shift; summary "$@" ;;
  *) echo "usage: $0 draw UNIT COUNT TEST FILE... | run [OUTDIR] | one ID [OUTDIR] | summary [OUTDIR]"; exit 2 ;;
esac
