#!/usr/bin/env bash
# Checks the cache line protocol models. Each model must pass as written, and
# each variant with one protocol rule cleared must fail, which shows that the
# model can see the case the rule is there for.
set -u
cd "$(dirname "$0")"
out=${BUILD:-../../build}/murphi
mkdir -p "$out"
command -v rumur >/dev/null || { echo "rumur not installed (apt package rumur)"; exit 1; }

check() {  # name file expect(pass|fail) [const-to-clear]
  local name=$1 file=$2 expect=$3 clear=${4:-}
  local src="$out/$name.m"
  if [ -n "$clear" ]; then
    sed "s/^\( *$clear *: *\)true;/\1false;/" "$file" >"$src"
    grep -q "^ *$clear *: *false;" "$src" || { echo "FAIL  $name: no constant $clear"; return 1; }
  else
    cp "$file" "$src"
  fi
  rumur --deadlock-detection off -q -o "$out/$name.c" "$src" || { echo "FAIL  $name: rumur"; return 1; }
  cc -O2 -mcx16 -o "$out/$name" "$out/$name.c" -lpthread || { echo "FAIL  $name: cc"; return 1; }
  timeout 300 "$out/$name" >"$out/$name.log" 2>&1
  local rc=$?
  local states
  states=$(grep -o '[0-9]* states,' "$out/$name.log" | tail -n 1 | tr -d ,)
  if [ $rc -eq 124 ]; then
    echo "FAIL  $name: ran past five minutes"; return 1
  elif [ "$expect" = pass ] && grep -q 'No error found' "$out/$name.log"; then
    echo "PASS  $name ($states)"
  elif [ "$expect" = fail ] && grep -qi 'error' "$out/$name.log" && ! grep -q 'No error found' "$out/$name.log"; then
    echo "PASS  $name: counterexample found ($(grep -m1 -i 'failed\|error:' "$out/$name.log" | head -c 120))"
  else
    echo "FAIL  $name: expected $expect, see $out/$name.log"; return 1
  fi
}

failed=0
check msg                 cache_msg.m pass                  || failed=1
check msg_merge_marked    cache_msg.m fail NO_MERGE_MARKED  || failed=1
check msg_error_shared    cache_msg.m fail ERR_OWNER_ONLY   || failed=1
check msg_abort_drops     cache_msg.m fail FILL_SURVIVES    || failed=1
check msg_abort_removes   cache_msg.m fail WAITER_SURVIVES  || failed=1
if [ -f cache_pipe.m ]; then
  check pipe              cache_pipe.m pass                 || failed=1
  check pipe_no_fill_bypass  cache_pipe.m fail FILL_BYPASS   || failed=1
  check pipe_no_merge_bypass cache_pipe.m fail MERGE_BYPASS  || failed=1
  check pipe_no_inval_bypass cache_pipe.m fail INVAL_BYPASS  || failed=1
fi
exit $failed
