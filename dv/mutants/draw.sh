#!/usr/bin/env bash
set -euo pipefail
cd "$(git rev-parse --show-toplevel)"

table=${MUTANT_TABLE:-dv/mutants/mutants.tsv}
seed=${MUTANT_SEED:-jujube}
control_count=${CONTROL_COUNT:-15}
data_count=${DATA_COUNT:-15}
units=${MUTANT_UNITS:-regs cmd dma spad seq recoder monitor dist pe acc vpu}
# A draw for new files names them here, and only their lines are candidates.
files=${MUTANT_FILES:-}

# OPERATORS
# Pairs of old and new text, tried in this order. The first one found in a line is its fault.
operators=(
  ' == '  ' != '
  ' != '  ' == '
  ' && '  ' || '
  ' || '  ' && '
  ' < '   ' <= '
  ' > '   ' >= '
  ' >= '  ' > '
  ' + '   ' - '
  ' - '   ' + '
  ' << '  ' >> '
  ' >> '  ' << '
  "1'b0"  "1'b1"
  "1'b1"  "1'b0"
  ' & '   ' | '
  ' | '   ' & '
  ' ^ '   ' | '
  '!'     ''
  '~'     ''
  'if ('  'if (!'
)

# CLASSES
# A line is control when it holds a condition, drives a flag, or drives a signal named below.
control_words='valid|ready|state|fire|busy|idle|done|start|stop|last|first|full|empty|grant|req|credit|stall|flush|abort|drain|pending|active|end|count|left|ptr|head|tail|issue|release|accept|enable|urgent|age'

# UNIT TESTS
# A unit without a testbench of its own is judged by the shared testbenches that read its file list.
tests_of() {
  local unit=$1 own='' near='' name list rest
  while read -r name list rest; do
    [[ -z $name || $name == '#'* || $list != dv/unit/* ]] && continue
    grep -qE "^$name[[:space:]]" dv/xfail.list && continue
    grep -qE "^[[:space:]]*(-f[[:space:]]+rtl/$unit/$unit\.f|rtl/$unit/[^[:space:]]+\.sv)[[:space:]]*$" "$list" || continue
    if [[ $list == "dv/unit/$unit/"* ]]; then
      own+=${own:+,}$name
    else
      near+=${near:+,}$name
    fi
  done <dv/tests.list
  echo "${own:-$near}"
}

# CANDIDATE LINES
# One row a line: class, unit, file, line, old text, new text.
candidates() {
  local unit file
  for unit in $units; do
    for file in rtl/"$unit"/*.sv; do
      [ -e "$file" ] || continue
      [ -z "$files" ] || [[ " $files " == *" $file "* ]] || continue
      OPERATORS=$(printf '%s\t%s\n' "${operators[@]}") CONTROL="$control_words" \
        awk -v unit="$unit" -v file="$file" '
        function trim(text) {
          sub(/^[ \t]+/, "", text)
          sub(/[ \t]+$/, "", text)
          return text
        }

        function fits(code, at, token,    before, after) {
          before = substr(code, at - 1, 1)
          after = substr(code, at + length(token), 1)
          if (token ~ /^[[:alnum:]]/ && before ~ /[[:alnum:]_'\'']/) return 0
          if (token ~ /[[:alnum:]]$/ && after ~ /[[:alnum:]_]/) return 0
          if (token ~ /^[!~]$/ && (after ~ /[=&|^~]/ || before ~ /[!=<>^~]/)) return 0
          return 1
        }

        function mutate(code,    i, at, from, rest) {
          for (i = 1; i <= op_count; i++) {
            rest = code
            from = 0
            while ((at = index(rest, op_old[i])) > 0) {
              if (fits(code, from + at, op_old[i]))
                return substr(code, 1, from + at - 1) op_new[i] substr(code, from + at + length(op_old[i]))
              from += at
              rest = substr(code, from + 1)
            }
          }
          return ""
        }

        BEGIN {
          op_count = split(ENVIRON["OPERATORS"], pairs, "\n")
          for (i = 1; i <= op_count; i++) {
            split(pairs[i], pair, "\t")
            op_old[i] = pair[1]
            op_new[i] = pair[2]
          }
          control = "(" ENVIRON["CONTROL"] ")"
        }

        # SKIPPED REGIONS
        in_block && /\*\// { in_block = 0; next }
        in_block { next }
        /^[ \t]*\/\*/ { if ($0 !~ /\*\//) in_block = 1; next }
        /^[ \t]*module[ \t]/ { header = ($0 !~ /;[ \t]*$/); next }
        header { if ($0 ~ /^[ \t]*\)[ \t]*;/) header = 0; next }
        /#\([ \t]*$/ { params = 1; next }
        params { if ($0 ~ /^[ \t]*\)/) params = 0; next }
        /^[ \t]*typedef.*\{/ { if ($0 !~ /\}/) in_type = 1; next }
        in_type { if ($0 ~ /\}/) in_type = 0; next }

        # SKIPPED LINES
        /\t|"|\$(display|error|fatal|warning|info)/ { next }
        /^[ \t]*(\/\/|`|$)/ { next }
        /^[ \t]*for[ \t]*\(/ { next }
        /^[ \t]*(module|endmodule|package|endpackage|import|export|parameter|localparam|typedef|function|endfunction|task|endtask)([ \t]|;|$)/ { next }
        /^[ \t]*(logic|wire|reg|bit|int|integer|genvar|input|output|inout|var)([ \t\[]|$)/ { next }
        /^[ \t]*[A-Za-z_][A-Za-z0-9_]*(_t|_e|_if)(\.[A-Za-z_]+)?[ \t]+[A-Za-z_][A-Za-z0-9_]*[ \t]*(\[.*\])?[ \t]*(;|\(|,)/ { next }
        /^[ \t]*(assert|assume|cover|property|endproperty|sequence|endsequence|bind|initial|final)([ \t(]|$)/ { next }
        /^[ \t]*(end[ \t]+else[ \t]+)?if[ \t]*\(!rst_n\)/ { next }

        {
          text = trim($0)
          code = text
          comment = ""
          if ((at = index(text, "//")) > 0) {
            code = trim(substr(text, 1, at - 1))
            comment = " " substr(text, at)
          }
          changed = mutate(code)
          if (changed == "" || changed == code) next
          target = code
          source = ""
          sub(/^assign[ \t]+/, "", target)
          if (match(target, /[ \t]*<?=[ \t]+/)) {
            source = substr(target, RSTART + RLENGTH)
            target = substr(target, 1, RSTART - 1)
          } else if (match(code, /^\.[[:alnum:]_]+/)) {
            target = substr(code, 2, RLENGTH - 1)
          } else {
            target = ""
          }
          class = "data"
          if (code ~ /(^|[^[:alnum:]_])(if|case|casez|unique|priority)[ \t]*\(/) class = "control"
          if (code ~ / (==|!=|&&|\|\||<|>|>=) |(^|[^!=<>])![^=]|=[ \t]*1'\''b[01];/) class = "control"
          if (target ~ control) class = "control"
          if (target != "" && (index(source, target " + ") == 1 || index(source, target " - ") == 1)) class = "control"
          print class "\t" unit "\t" file "\t" FNR "\t" text "\t" changed comment
        }' "$file"
    done
  done
}

# The same seed gives the same stream, and with it the same shuffle, on any machine.
random_stream() {
  openssl enc -aes-256-ctr -pass pass:"$1" -nosalt -md sha256 </dev/zero 2>/dev/null
}

# CHECKS
[ "$(random_stream check | head -c 16 | wc -c)" -eq 16 ] || { echo "error: openssl gives no random stream"; exit 1; }
declare -A unit_tests
for unit in $units; do
  [ -f "rtl/$unit/$unit.f" ] || { echo "error: no unit $unit (rtl/$unit/$unit.f)"; exit 1; }
  unit_tests[$unit]=$(tests_of "$unit")
  [ -n "${unit_tests[$unit]}" ] || { echo "error: no test in dv/tests.list reads rtl/$unit/$unit.f"; exit 1; }
done

# POOL
pool=$(mktemp)
rows=$(mktemp)
trap 'rm -f "$pool" "$rows"' EXIT
candidates | LC_ALL=C sort -t$'\t' -k3,3 -k4,4n >"$pool"
[ -f "$table" ] && cp "$table" "$rows"
kept=$(wc -l <"$rows")
last_id=$(awk -F'\t' '$1 ~ /^m[0-9]+$/ { n = substr($1, 2) + 0; if (n > max) max = n } END { print max + 0 }' "$rows")

# DRAW
# A line already in the table is passed over, so a later draw adds new rows only.
draw() {
  local class=$1 count=$2 drawn=0 unit file line old new
  while IFS=$'\t' read -r _ unit file line old new; do
    [ "$drawn" -lt "$count" ] || break
    FILE="$file" OLD="$old" awk -F'\t' '$4 == ENVIRON["FILE"] && $6 == ENVIRON["OLD"] { found = 1 } END { exit !found }' \
      "$rows" && continue
    last_id=$((last_id + 1))
    printf 'm%02d\t%s\t%s\t%s\t%s\t%s\t%s\t%s\n' "$last_id" "$class" "$unit" "$file" "$line" "$old" "$new" \
      "${unit_tests[$unit]}" >>"$rows"
    drawn=$((drawn + 1))
  done < <(awk -F'\t' -v class="$class" '$1 == class' "$pool" | shuf --random-source=<(random_stream "$seed-$class"))
  [ "$drawn" -eq "$count" ] || { echo "error: only $drawn $class lines left to draw"; exit 1; }
}

draw control "$control_count"
draw data "$data_count"

# TABLE
if [ ! -s "$table" ]; then
  {
    echo '# Deliberate test bugs. Each row is applied only to a copy of the tree under build/mutants, never to the design.'
    printf '# id\tclass\tunit\tfile\tline\told\tnew\ttest\n'
  } >"$table"
fi
tail -n +"$((kept + 1))" "$rows" >>"$table"
echo "$table: $(grep -vc '^#' "$table") rows"
