#!/usr/bin/env bash
# usage: dv/mutants/draw.sh -n COUNT -t TEST [-s SEED] [-k control|data] [-o TABLE] RTL_FILE...
set -euo pipefail

count=0 test="" seed=1 only_kind=""
table=dv/mutants/mutants.tsv
while getopts "n:t:s:k:o:" opt; do
  case $opt in
    n) count=$OPTARG ;;
    t) test=$OPTARG ;;
    s) seed=$OPTARG ;;
    k) only_kind=$OPTARG ;;
    o) table=$OPTARG ;;
    *) exit 2 ;;
  esac
done
shift $((OPTIND - 1))
if [[ $count -lt 1 || -z $test || $# -lt 1 || ! $only_kind =~ ^(control|data)?$ ]]; then
  echo "usage: $0 -n COUNT -t TEST [-s SEED] [-k control|data] [-o TABLE] RTL_FILE..." >&2
  exit 2
fi

header='# Mutant table: deliberate test bugs. Each row is one small change to one line
# of the RTL. It is applied only to a copy (build/mutants/<id>/rtl), never to rtl/,
# to show that the named test catches it (dv/mutants/run.sh, make mutants).
# Rows are only added (dv/mutants/draw.sh), never rewritten. A row that survives
# needs a better test, or a reason in the waiver column (at most two waivers).
# A survivor still open is marked "known: reason" and listed in the known issues.
# Columns, tab-separated: id, file, line, old (whole line), new (whole line),
# kind (control or data), tests that should catch it (run.sh sets their order), waiver (empty, or the reason).'
if [[ ! -s $table ]]; then
  mkdir -p "$(dirname "$table")"
  printf '%s\n' "$header" >"$table"
  printf 'id\tfile\tline\told\tnew\tkind\ttest\twaiver\n' >>"$table"
fi

# next id
last=$(awk -F'\t' '$1 ~ /^M[0-9]+$/ { n = substr($1, 2) + 0; if (n > m) m = n } END { print m + 0 }' "$table")

# seeded random stream, so that a draw can be repeated
stream() {
  perl -MDigest::MD5=md5_hex -e 'srand(hex(substr(md5_hex($ARGV[0]), 0, 8)));
    print pack("N", int(rand(4294967296))) while 1' "$1"
}

# the order of this list is part of the draw, so append new operators at the end
ops=(
  'eq_to_ne|s/ == / != /'
  'ne_to_eq|s/ != / == /'
  'lt_to_le|s/ < / <= /'
  'gt_to_ge|s/ > / >= /'
  'ge_to_gt|s/ >= / > /'
  'plus_to_minus|s/ \+ / - /'
  'minus_to_plus|s/ - / + /'
  'and_to_or|s/ && / || /'
  'or_to_and|s/ \|\| / && /'
  'band_to_bor|s/ & / | /'
  'bor_to_band|s/ \| / & /'
  'not_removed|s/!(?!=)//'
  'inv_removed|s/~//'
  'const_0_to_1|s/1'"'"'b0/1'"'"'b1/'
  'const_1_to_0|s/1'"'"'b1/1'"'"'b0/'
  'zero_to_ones|s/'"'"'0\b/'"'"'1/'
  'nxt_swapped|s/\b(\w+)_r(\s*<=\s*)\w+_nxt;/$1_r$2$1_r;/'
  'index_plus_1|s/\[(\d+)\]/"[".($1+1)."]"/e'
)

# sets kind to control or data
line_kind() {
  kind=data
  if [[ $1 =~ (if[[:space:]]*\(|case|\?|==|!=|<[^=]|>|&&|\|\||busy|done|valid|_en|full|empty|start|state|ptr|count|steps|_we|_re) ]]; then
    kind=control
  fi
}

# candidate lines
candidates=$(
  for f in "$@"; do
    case $f in *_pkg.sv | */pkg/*) continue ;; esac
    grep -q '^\s*package\b' "$f" && continue
    awk -v file="$f" '
      /^[[:space:]]*`ifndef[[:space:]]+SYNTHESIS([^[:alnum:]_]|$)/ { stop = 1 }
      tolower($0) ~ /(\/\/|\/\*).*assertions/ { stop = 1 }
      stop { next }
      /^[[:space:]]*$/ || /^[[:space:]]*\/\// { next }
      /^[[:space:]]*(input|output|inout|logic|wire|reg|bit|int|integer|parameter|localparam|typedef|import|module|endmodule|function|endfunction|task|endtask|genvar)([^[:alnum:]_]|$)/ { next }
      /^[[:space:]]*(begin|end|else|endcase|endgenerate|default:|\);|\)[[:space:]]*\(|`)/ { next }
      /assert|assume|cover|property|\$error|\$fatal|\$display/ { next }
      /^[[:space:]]*(always_ff|always_comb|always|initial)([^[:alnum:]_]|$)/ && !/<=|=/ { next }
      { printf "%s\t%d\t%s\n", file, NR, $0 }
    ' "$f"
  done
)
if [[ -n $only_kind && -n $candidates ]]; then
  kept=""
  while IFS= read -r row; do
    line_kind "${row#*$'\t'*$'\t'}"
    if [[ $kind == "$only_kind" ]]; then
      kept+=$row$'\n'
    fi
  done <<<"$candidates"
  candidates=${kept%$'\n'}
fi
[[ -n $candidates ]] || { echo "draw: no candidate lines${only_kind:+ of kind $only_kind}" >&2; exit 1; }

# lines already drawn
taken=$(awk -F'\t' '$1 ~ /^M[0-9]+$/ { print $2 "\t" $3 }' "$table")

drawn=0 id=$last
while IFS=$'\t' read -r file line text; do
  [[ $drawn -ge $count ]] && break
  if grep -qxF "$file"$'\t'"$line" <<<"$taken"; then continue; fi
  [[ $text == *$'\t'* ]] && continue
  # operators that change this line
  matching=()
  for op in "${ops[@]}"; do
    new=$(perl -pe "${op#*|}" <<<"$text")
    [[ $new != "$text" ]] && matching+=("${op%%|*}|$new")
  done
  [[ ${#matching[@]} -eq 0 ]] && continue
  pick=$(printf '%s\n' "${matching[@]}" | shuf -n 1 --random-source=<(stream "$seed-$id-$line"))
  new=${pick#*|}
  line_kind "$text"
  id=$((id + 1))
  printf 'M%03d\t%s\t%s\t%s\t%s\t%s\t%s\t\n' "$id" "$file" "$line" "$text" "$new" "$kind" "$test" >>"$table"
  echo "M$(printf '%03d' "$id") $file:$line ${pick%%|*}"
  drawn=$((drawn + 1))
done < <(shuf --random-source=<(stream "$seed-$last") <<<"$candidates")

echo "draw: $drawn mutants added to $table"
