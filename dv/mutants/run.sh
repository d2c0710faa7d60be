#!/usr/bin/env bash
# usage: dv/mutants/run.sh [TABLE]
set -uo pipefail

root=$(cd "$(dirname "$0")/../.." && pwd)
cd "$root" || exit 2
table=${1:-dv/mutants/mutants.tsv}
out=$root/build/mutants
jobs=${MUTANT_JOBS:-$(nproc 2>/dev/null || echo 2)}
export TEST_TIMEOUT=${TEST_TIMEOUT:-300}
max_waivers=2

rows=()
if [[ -f $table ]]; then
  mapfile -t rows < <(awk -F'\t' '$1 ~ /^M[0-9]+$/' "$table")
fi
if [[ ${#rows[@]} -eq 0 ]]; then
  echo "mutants: no mutants drawn yet ($table has no rows)"
  exit 0
fi

rm -rf "$out"
mkdir -p "$out"

# baselines on the real rtl
# the test column may name several tests, tried in order
tests=$(printf '%s\n' "${rows[@]}" | cut -f7 | tr ' ' '\n' | sort -u)
bad_base=0
printf '%s\n' $tests | xargs -P "$jobs" -I{} make test-one T={} TEST_OUT="$out/baseline" >/dev/null 2>&1
for t in $tests; do
  if [[ $(cat "$out/baseline/$t.rc" 2>/dev/null) != 0 ]]; then
    echo "mutants: baseline $t does not pass on rtl/ ($out/baseline/$t.log)"
    bad_base=1
  fi
done
if [[ $bad_base -ne 0 ]]; then
  echo "mutants: FAILED (baselines)"
  exit 1
fi

run_one() {
  local row=$1 id file line old new kind test waiver dir cur rc result t
  IFS=$'\t' read -r id file line old new kind test waiver <<<"$row"
  dir=$out/$id
  mkdir -p "$dir"
  if [[ $file != rtl/* || ! -f $file ]]; then
    echo gone >"$dir/result"
    return
  fi
  cp -a rtl "$dir/rtl"
  cur=$(sed -n "${line}p" "$dir/$file")
  # a line that moved keeps its row when its text is still unique in the file
  if [[ $cur != "$old" ]]; then
    mapfile -t at < <(OLD=$old awk '$0 == ENVIRON["OLD"] { print NR }' "$dir/$file")
    if [[ ${#at[@]} -ne 1 ]]; then
      echo gone >"$dir/result"
      return
    fi
    line=${at[0]}
    echo "$line" >"$dir/moved"
  fi
  NEW=$new N=$line awk 'NR == ENVIRON["N"] { print ENVIRON["NEW"]; next } { print }' \
    "$dir/$file" >"$dir/mutated" && mv "$dir/mutated" "$dir/$file"
  diff <(sed -n "${line}p" "$dir/$file") <(printf '%s\n' "$new") >/dev/null || {
    echo "not built" >"$dir/result"
    return
  }
  result="survived"
  for t in $test; do
    make test-one T="$t" RTL_DIR="$dir/rtl" TEST_OUT="$dir/tests" >>"$dir/make.log" 2>&1
    rc=$(cat "$dir/tests/$t.rc" 2>/dev/null || echo none)
    case $rc in
      0) continue ;;
      1) result="killed by $t" ;;
      3) result="survived (timeout in $t)" ;;
      *) result="not built" ;;
    esac
    break
  done
  # a survivor marked equivalent needs its proof to pass
  if [[ $result == survived && $waiver == equivalent:* ]]; then
    mkdir -p "$dir/equiv"
    cp -a rtl "$dir/equiv/gold"
    cp -a "$dir/rtl" "$dir/equiv/gate"
    cp "${waiver#equivalent: }" "$dir/equiv/proof.eqy"
    if (cd "$dir/equiv" && timeout 900 eqy -f proof.eqy -j 4 >eqy.log 2>&1); then
      result="equivalent (proved)"
    else
      result="survived (equivalence not proved)"
    fi
  fi
  echo "$result" >"$dir/result"
}
export -f run_one
export out

printf '%s\n' "${rows[@]}" | tr '\n' '\0' |
  xargs -0 -P "$jobs" -I{} bash -c 'run_one "$1"' _ {}

killed=0 survived=0 notbuilt=0 gone=0 waived=0 unwaived=0 n_waivers=0 equivalent=0 known=0
printf '%-6s %-44s %s\n' id "file:line" result
for row in "${rows[@]}"; do
  IFS=$'\t' read -r id file line old new kind test waiver <<<"$row"
  res=$(cat "$out/$id/result" 2>/dev/null || echo "not built")
  [[ -n $waiver && $waiver != equivalent:* && $waiver != known:* ]] && n_waivers=$((n_waivers + 1))
  case $res in
    killed*) killed=$((killed + 1)) ;;
    equivalent*) equivalent=$((equivalent + 1)) ;;
    survived*)
      survived=$((survived + 1))
      if [[ $waiver == known:* ]]; then
        # an open survivor, listed in the known issues like a failing test
        known=$((known + 1))
        res="$res, KNOWN ${waiver#known: }"
      elif [[ -n $waiver && $waiver != equivalent:* ]]; then
        waived=$((waived + 1))
        res="$res, waived: $waiver"
      else
        unwaived=$((unwaived + 1))
      fi
      ;;
    gone)
      gone=$((gone + 1))
      res="gone: the drawn line is no longer in the file"
      ;;
    *) notbuilt=$((notbuilt + 1)) ;;
  esac
  [[ -f $out/$id/moved ]] && res="$res (line moved to $(cat "$out/$id/moved"))"
  printf '%-6s %-44s %s\n' "$id" "$file:$line" "$res"
done
[[ $gone -gt 0 ]] && echo "$gone rows gone (their line changed; draw new ones)"
echo "$killed killed, $equivalent proved equivalent, $survived survived, $notbuilt not built"
[[ $known -gt 0 ]] && echo "$known survivors are open known issues (doc/known_issues.rst), not waivers"
status=0
if [[ $unwaived -gt 0 ]]; then
  echo "mutants: FAILED: $unwaived survived without a waiver"
  status=1
fi
if [[ $n_waivers -gt $max_waivers ]]; then
  echo "mutants: FAILED: $n_waivers waivers (at most $max_waivers)"
  status=1
fi
exit $status
