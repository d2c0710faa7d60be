#!/usr/bin/env bash
# usage: dv/mutants/run.sh [TABLE]
set -uo pipefail

root=$(cd "$(dirname "$0")/../.." && pwd)
cd "$root" || exit 2
table=${1:-dv/mutants/mutants.tsv}
history=dv/mutants/history.tsv
out=$root/build/mutants
jobs=${MUTANT_JOBS:-2}
max_waivers=2
# a proof's wall-clock limit, with room for a loaded machine, since the longest
# proof takes about 700 s of processor time
proof_limit=1800

# the runs on copies never share a result
unset TEST_ONCE TEST_TIMEOUT

# every line of the table is a comment, the column names or a row of eight
# columns that names a test, and no id is used twice
if [[ ! -f $table ]]; then
  echo "mutants: FAILED: no table $table"
  exit 1
fi
mapfile -t bad_lines < <(awk -F'\t' '
  /^#/ || /^id\t/ || /^[[:space:]]*$/ { next }
  $1 !~ /^M[0-9]+$/ { printf "line %d of %s is not a row\n", FNR, FILENAME; next }
  NF != 8 { printf "row %s has %d columns, not 8\n", $1, NF }
  $7 !~ /[^ ]/ { printf "row %s names no test\n", $1 }
  $1 in seen { printf "row %s is in the table twice\n", $1 }
  { seen[$1] = 1 }' "$table")
if [[ ${#bad_lines[@]} -gt 0 ]]; then
  printf 'mutants: FAILED: %s\n' "${bad_lines[@]}"
  exit 1
fi
rows=()
mapfile -t rows < <(awk -F'\t' '$1 ~ /^M[0-9]+$/' "$table")
if [[ ${#rows[@]} -eq 0 ]]; then
  echo "mutants: FAILED: $table has no rows"
  exit 1
fi

rm -rf "$out"
mkdir -p "$out/baseline"

# order of each row's tests
# The test that killed the row last time goes first, then the rest from the
# cheapest up, by their processor time in the last run. A test's wall-clock
# limit is ten times that time plus two minutes, 300 s for a test not yet timed.
touch "$history"
order_tests() {
  local id=$1
  shift
  awk -v id="$id" -v list="$*" '
    FNR == NR && $1 == "kill" && $2 == id { first = $3 }
    FNR == NR && $1 == "cpu" { cpu[$2] = $3 }
    FNR == NR { next }
    END {
      n = split(list, t, " ")
      for (i = 1; i <= n; i++) {
        key = (t[i] == first) ? -1 : ((t[i] in cpu) ? cpu[t[i]] : 1e9)
        limit = (t[i] in cpu) ? int(120 + 10 * cpu[t[i]]) : 300
        if (limit > 900) limit = 900
        printf "%s %d %s:%d\n", key, i, t[i], limit
      }
    }' FS='\t' "$history" /dev/null | sort -g -k1,1 -k2,2n | awk '{ printf "%s ", $3 }'
}

# tests on the real rtl, run only when a mutant fails one of them
# A failure on a mutant counts as a kill only if the same test passes here.
# Each test runs here at most once, whichever row asks first. In make ci,
# MUTANT_BASELINE_OUT is make test's folder and MUTANT_BASELINE_TESTS its
# tests. The result of such a test is then make test's own run, made here
# under the lock that make test's run waits on (TEST_ONCE) when it has not run
# yet, so that it runs once. Those made here are listed in baseline/shared.txt
# so that make ci can count them in make test alone.
baseline() {
  local t=$1 limit=$2 shared=${MUTANT_BASELINE_OUT:-}
  if [[ -n $shared && " ${MUTANT_BASELINE_TESTS:-} " == *" $t "* ]]; then
    (
      flock 9
      if [[ ! -f $shared/$t.rc ]]; then
        make run-test-"$t" TEST_OUT="$shared" >/dev/null 2>&1
        echo "$shared/$t.cpu" >>"$out/baseline/shared.txt"
      fi
    ) 9>"$shared/$t.lock"
    touch "$out/baseline/$t.shared"
    cat "$shared/$t.rc" 2>/dev/null || echo none
    return
  fi
  (
    flock 9
    if [[ ! -f $out/baseline/$t.rc ]]; then
      TEST_TIMEOUT=$limit make test-one T="$t" TEST_OUT="$out/baseline" >/dev/null 2>&1
    fi
  ) 9>"$out/baseline/$t.lock"
  cat "$out/baseline/$t.rc" 2>/dev/null || echo none
}

# proof that the mutated copy equals the real rtl
# It runs from the row's folder, with gold/ the real rtl and gate/ the copy.
prove() {
  local dir=$1 proof=$2 rc
  mkdir -p "$dir/equiv"
  cp -a rtl "$dir/equiv/gold"
  cp -a "$dir/rtl" "$dir/equiv/gate"
  case $proof in
    *.eqy)
      cp "$proof" "$dir/equiv/proof.eqy"
      (
        cd "$dir/equiv" || exit 2
        timeout --kill-after=10 "$proof_limit" eqy -f proof.eqy -j 1 >proof.log 2>&1
        rc=$?
        times >proof.times
        exit $rc
      )
      rc=$?
      ;;
    *.sby)
      cp "$proof" "$dir/equiv/proof.sby"
      (
        cd "$dir/equiv" || exit 2
        timeout --kill-after=10 "$proof_limit" sby -f proof.sby >proof.log 2>&1
        rc=$?
        times >proof.times
        exit $rc
      )
      rc=$?
      ;;
    *.py)
      # a script for yosys's Python, which writes PASS to the file status
      cp "$proof" "$dir/equiv/proof.py"
      (
        cd "$dir/equiv" || exit 2
        PYTHONDONTWRITEBYTECODE=1 PROOF_LIB=$root/dv/mutants/equiv timeout --kill-after=10 "$proof_limit" yosys -q -l proof.log -y proof.py >/dev/null 2>&1
        rc=$?
        times >proof.times
        [[ $rc -eq 0 && $(cat status 2>/dev/null) == PASS ]]
      )
      rc=$?
      ;;
    *)
      echo "no way to run $proof" >"$dir/equiv/proof.log"
      rc=2
      ;;
  esac
  [[ -f $dir/equiv/proof.times ]] && sed '$!d' "$dir/equiv/proof.times" >"$dir/proof.cpu"
  return $rc
}

run_one() {
  local row=$1 order id file line old new kind test waiver dir cur rc base result t limit entry proof_tried=0
  IFS=$'\t' read -r order id file line old new kind test waiver <<<"$row"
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

  # A proved mutant is the same design as rtl/, so its tests would only repeat
  # the real rtl's runs. Without the proof every test of the row runs.
  if [[ $waiver == equivalent:* ]]; then
    if prove "$dir" "${waiver#equivalent: }"; then
      echo "equivalent (proved)" >"$dir/result"
      return
    fi
    proof_tried=1
  fi

  # A test that fails on rtl/ as well (a known failure) decides nothing, so the row
  # goes on to its next test, and survives if no other test kills it.
  result="survived"
  failing_base=""
  for entry in $order; do
    t=${entry%:*}
    limit=${entry##*:}
    TEST_TIMEOUT=$limit make test-one T="$t" RTL_DIR="$dir/rtl" TEST_OUT="$dir/tests" >>"$dir/make.log" 2>&1
    rc=$(cat "$dir/tests/$t.rc" 2>/dev/null || echo none)
    case $rc in
      0) continue ;;
      1)
        base=$(baseline "$t" "$limit")
        if [[ $base != 0 ]]; then
          failing_base="$failing_base $t"
          continue
        fi
        result="killed by $t"
        echo "$t" >"$dir/killer"
        ;;
      3) result="survived (timeout in $t)" ;;
      *) result="not built" ;;
    esac
    break
  done
  if [[ $result == survived && $proof_tried -eq 1 ]]; then
    result="survived (equivalence not proved)"
  fi
  if [[ $result == survived* && -n $failing_base ]]; then
    result="$result (failing on rtl/ as well:$failing_base)"
  fi
  echo "$result" >"$dir/result"
}
export -f run_one baseline prove
export out root proof_limit

for row in "${rows[@]}"; do
  IFS=$'\t' read -r id file line old new kind test waiver <<<"$row"
  printf '%s\t%s\0' "$(order_tests "$id" $test)" "$row"
done | xargs -0 -P "$jobs" -n 1 bash -c 'run_one "$1"' _

# Every row ends as killed, proved, waived, known or failing. A row that could
# not run (gone, not built, no result) fails like a survivor without a waiver.
killed=0 proved=0 waived=0 known=0 failing=0 n_waivers=0
failing_ids=()
printf '%-6s %-44s %s\n' id "file:line" result
for row in "${rows[@]}"; do
  IFS=$'\t' read -r id file line old new kind test waiver <<<"$row"
  res=$(cat "$out/$id/result" 2>/dev/null || echo "no result")
  [[ -n $waiver && $waiver != equivalent:* && $waiver != known:* ]] && n_waivers=$((n_waivers + 1))
  case $res in
    killed*) killed=$((killed + 1)) ;;
    equivalent*) proved=$((proved + 1)) ;;
    survived*)
      if [[ $waiver == known:* ]]; then
        # an open survivor, listed in the known issues like a failing test
        known=$((known + 1))
        res="$res, KNOWN ${waiver#known: }"
      elif [[ -n $waiver && $waiver != equivalent:* ]]; then
        waived=$((waived + 1))
        res="$res, waived: $waiver"
      else
        failing=$((failing + 1))
        failing_ids+=("$id")
      fi
      ;;
    gone)
      failing=$((failing + 1))
      failing_ids+=("$id")
      res="gone: the drawn line is no longer in the file"
      ;;
    *)
      failing=$((failing + 1))
      failing_ids+=("$id")
      ;;
  esac
  [[ -f $out/$id/moved ]] && res="$res (line moved to $(cat "$out/$id/moved"))"
  printf '%-6s %-44s %s\n' "$id" "$file:$line" "$res"
done

# processor time, from the times of every test run and proof
seconds() {
  awk '{ for (i = 1; i <= NF; i++) { split($i, a, "m"); sub("s", "", a[2]); s += a[1] * 60 + a[2] } }
       END { printf "%.0f", s }' "$@" /dev/null
}
mapfile -t test_cpu < <(find "$out" -path '*/tests/*.cpu' -o -path '*/baseline/*.cpu')
mapfile -t proof_cpu < <(find "$out" -name proof.cpu)
echo "processor time: $(seconds "${test_cpu[@]}" "${proof_cpu[@]}") s" \
  "(tests: ${#test_cpu[@]} runs, $(find "$out/baseline" -name '*.cpu' | wc -l) of them on rtl/, $(seconds "${test_cpu[@]}") s;" \
  "proofs: ${#proof_cpu[@]}, $(seconds "${proof_cpu[@]}") s)"
shared_runs=$(find "$out/baseline" -name '*.shared' | wc -l)
if [[ $shared_runs -gt 0 ]]; then
  echo "results on rtl/ of make test read: $shared_runs, of them made here: $(sed -n '$=' "$out/baseline/shared.txt" 2>/dev/null || echo 0)" \
    "(their time is in make test's)"
fi

# history for the next run: each row's killer and each test's processor time
# The time kept for a test is the longest of its passing runs here, or the one
# from before when it did not pass here. MUTANT_RECORD=1 writes it to dv/mutants/.
{
  echo "# written by dv/mutants/run.sh (kill: the test that killed a row; cpu: seconds of a passing run)"
  for row in "${rows[@]}"; do
    id=${row%%$'\t'*}
    [[ -f $out/$id/killer ]] && printf 'kill\t%s\t%s\n' "$id" "$(cat "$out/$id/killer")"
  done
  {
    shared_cpu=()
    for f in "$out"/baseline/*.shared; do
      [[ -f $f ]] && shared_cpu+=("$MUTANT_BASELINE_OUT/$(basename "$f" .shared).cpu")
    done
    for f in "$out"/*/tests/*.cpu "$out"/baseline/*.cpu "${shared_cpu[@]}"; do
      [[ -f $f && $(cat "${f%.cpu}.rc" 2>/dev/null) == 0 ]] || continue
      printf 'new\t%s\t%s\n' "$(basename "$f" .cpu)" "$(seconds "$f")"
    done
    awk -F'\t' '$1 == "cpu" { printf "old\t%s\t%s\n", $2, $3 }' "$history"
  } | awk -F'\t' '
      $1 == "new" { if (!($2 in n) || $3 > n[$2]) n[$2] = $3 }
      $1 == "old" { o[$2] = $3 }
      END {
        for (t in o) if (!(t in n)) n[t] = o[t]
        for (t in n) printf "cpu\t%s\t%s\n", t, n[t]
      }' | sort
} >"$out/history.tsv"
if [[ ${MUTANT_RECORD:-0} == 1 ]]; then
  cp "$out/history.tsv" "$history"
fi

[[ $known -gt 0 ]] && echo "$known survivors are open known issues (doc/known_issues.rst), not waivers"
status=0
if [[ $failing -gt 0 ]]; then
  echo "mutants: FAILED: survived without a waiver or did not run: ${failing_ids[*]}"
  status=1
fi
if [[ $n_waivers -gt $max_waivers ]]; then
  echo "mutants: FAILED: $n_waivers waivers (at most $max_waivers)"
  status=1
fi
echo "mutants: $killed killed, $proved proved equivalent, $waived waived, $known known," \
  "$failing failing, of ${#rows[@]} rows in $table"
exit $status
