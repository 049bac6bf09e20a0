#!/bin/sh
set -u

ROOT=$(cd "$(dirname "$0")/.." && pwd)
BUILD=${MODEL_BUILD:-$ROOT/build/model}
THREADS=${MODEL_THREADS:-2}
LIMIT=${MODEL_TIME_LIMIT:-300}
SELECT="$*"

mkdir -p "$BUILD" || exit 1

for tool in rumur cc timeout; do
  if ! command -v "$tool" >/dev/null 2>&1; then
    case $tool in
      rumur) echo "MODEL FAILED: rumur not found (Debian package rumur: apt-get install rumur)" ;;
      *) echo "MODEL FAILED: $tool not found" ;;
    esac
    exit 1
  fi
done

failures=0
ran=""

# check NAME MODEL EXPECT [SED-ARGS]
# EXPECT is "pass" or a message that the verifier must report. A broken copy is
# the model edited by SED-ARGS, and it passes only when caught.
check() {
  name=$1
  model=$ROOT/model/$2
  expect=$3
  shift 3

  if [ -n "$SELECT" ]; then
    case " $SELECT " in
      *" $name "*) ;;
      *) return ;;
    esac
  fi
  ran="$ran $name"

  if [ ! -f "$model" ]; then
    echo "FAIL $name: $model missing"
    failures=$((failures + 1))
    return
  fi

  source=$BUILD/$name.m
  if [ $# -gt 0 ]; then
    sed "$@" "$model" >"$source"
    if cmp -s "$model" "$source"; then
      echo "FAIL $name: the edit did not apply"
      failures=$((failures + 1))
      return
    fi
  else
    cp "$model" "$source"
  fi

  if ! rumur --quiet --threads "$THREADS" --colour off --output "$BUILD/$name.c" "$source" \
      >"$BUILD/$name.gen.log" 2>&1; then
    echo "FAIL $name: rumur failed, see $BUILD/$name.gen.log"
    failures=$((failures + 1))
    return
  fi
  if ! cc -O2 -mcx16 -o "$BUILD/$name" "$BUILD/$name.c" -lpthread \
      >"$BUILD/$name.cc.log" 2>&1; then
    echo "FAIL $name: cc failed, see $BUILD/$name.cc.log"
    failures=$((failures + 1))
    return
  fi

  start=$(date +%s)
  timeout "$LIMIT" "$BUILD/$name" >"$BUILD/$name.log" 2>&1
  status=$?
  seconds=$(($(date +%s) - start))
  states=$(sed -n 's/^[[:space:]]*\([0-9]*\) states, .*/\1/p' "$BUILD/$name.log" | tail -n 1)

  if [ "$status" -eq 124 ]; then
    echo "FAIL $name: over the ${LIMIT} s limit"
    failures=$((failures + 1))
  elif [ "$expect" = pass ]; then
    if [ "$status" -eq 0 ] && grep -q "No error found" "$BUILD/$name.log"; then
      echo "PASS $name: ${states:-?} states, ${seconds} s"
    else
      echo "FAIL $name: exit $status, see $BUILD/$name.log"
      failures=$((failures + 1))
    fi
  else
    if [ "$status" -ne 0 ] && grep -qF "$expect" "$BUILD/$name.log"; then
      echo "PASS $name: caught \"$expect\" after ${states:-?} states, ${seconds} s"
    else
      echo "FAIL $name: expected \"$expect\", exit $status, see $BUILD/$name.log"
      failures=$((failures + 1))
    fi
  fi
}

# MODELS
check retry_link retry_link.m pass
check mode_switch mode_switch.m pass
check replay_ll replay_ll.m pass
check retry_pipe retry_pipe.m pass
check mode_retrain mode_retrain.m pass
check bringup_late bringup_late.m pass

# BROKEN COPIES
check retry_link_stale_pointer retry_link.m "replay pointer outside the unacked range" \
  -e 's/elsif tx\[e\]\.replaying & offset >= ptr_pos then/elsif false \& offset >= ptr_pos then/'
check retry_link_ack_field_w retry_link.m "liveness property \"every payload delivered and acked\" violated" \
  -e 's/^  ACK_MOD: 4;/  ACK_MOD: 2;/'
check retry_link_valid_w retry_link.m "liveness property \"every payload delivered and acked\" violated" \
  -e 's/^  if offset > outstanding(e) then/  if offset >= WINDOW then return; end;\n&/'
check retry_link_no_timeout retry_link.m "liveness property \"every payload delivered and acked\" violated" \
  -e 's/^    outstanding(e) > 0$/    false/'
check mode_switch_retrain_new_mode mode_switch.m \
  "flit packed for the larger space sent in the smaller mode" \
  -e 's/^    mode := larger(old_mode, new_mode);/    mode := new_mode;/'
check mode_switch_no_drain mode_switch.m \
  "flit packed for the larger space sent in the smaller mode" \
  -e 's/^  phase = DRAIN & !large_flit_stored() & /  phase = DRAIN \& /'
check mode_switch_count_good_only mode_switch.m "control flits disagree on the switch slot" \
  -e '/^rule "receive corrupted flit"/,/^end;/s/^  count_slot();/  -- slot not counted/'
check mode_switch_no_replay_limit mode_switch.m \
  "liveness property \"every payload delivered and the switch finished\" violated" \
  -e 's/^  stalls = REPLAY_LIMIT$/  false/'
check replay_ll_ready_ignores_slot replay_ll.m "held LL message has a slot" \
  -e 's/^  return !ll_held & !reserved;/  return !ll_held;/'
check replay_ll_no_reservation replay_ll.m "replay stopped by LL traffic" \
  -e 's/^  reserved := true;/  reserved := false;/'
check replay_ll_window_short replay_ll.m "message delivered twice" \
  -e 's/^  WINDOW: 4; /  WINDOW: 2; /'
check replay_ll_numbers_small replay_ll.m "fresh message taken for a repeat" \
  -e 's/^  NUMS: 8; /  NUMS: 4; /' -e 's/^  FIRST_NUM: 6; /  FIRST_NUM: 2; /'
check replay_ll_far_behind_repeat replay_ll.m "fresh message taken for a repeat" \
  -e 's/^  return win_valid & behind(n) < WINDOW & win_map\[behind(n)\];/  return win_valid \& behind(n) <= NUMS \/ 2 \& (behind(n) >= WINDOW | win_map[behind(n)]);/'
check retry_pipe_stale_pointer retry_pipe.m "replay pointer names an unacked flit" \
  -e 's/^    elsif replaying_r & replaying_nxt & offset >= ptr_pos then/    elsif false then/'
check retry_pipe_abort_ignores_ack retry_pipe.m "replay pointer names an unacked flit" \
  -e '/^  if abort then/,/^  end;/s/^    if ack_good then/    if false then/'
check retry_pipe_free_on_ack retry_pipe.m "replay reads a freed or unwritten beat" \
  -e '/^    if slot_on_r & cur_kind = REPLAY & cur_seq % WINDOW = e then keep := true; end;/d'
# The capture of sw_seq_r in kd_pack_slot as written, which misses a flit
# decided in the cycle of the switch request. It is listed as a known issue.
check retry_pipe_drain_misses_request_cycle retry_pipe.m \
  "flit packed for the larger space sent in the smaller mode" \
  -e 's/^    if new_valid & large_new then$/    if false then/'
check mode_retrain_leader_bit mode_retrain.m \
  "flit packed for the larger space sent in the smaller mode" \
  -e 's/^  any_busy := busy(0) | busy(1);/  any_busy := busy(LEADER);/'
check mode_retrain_tx_bit mode_retrain.m \
  "flit packed for the larger space sent in the smaller mode" \
  -e 's/^  return agreed\[e\] & !(tx\[e\].done & rx\[e\].mode = new_mode);/  return agreed[e] \& !tx[e].done;/'
# The receiver of today, which takes early flits like any other. Its bridges
# drop the lines while link_down is high, and its acks free them at the peer.
check bringup_late_early_delivery bringup_late.m "payload lost" \
  -e 's/^  return !up\[e\];$/  return false;/'
check bringup_late_gap_in_episode bringup_late.m "flit beyond a gap without an open error episode" \
  -e 's/^          assert rx\[e\]\.nak_open | rx\[e\]\.missed /          assert rx[e].nak_open /'

for name in $SELECT; do
  case " $ran " in
    *" $name "*) ;;
    *)
      echo "FAIL $name: no such check"
      failures=$((failures + 1))
      ;;
  esac
done

if [ "$failures" -ne 0 ]; then
  echo "MODEL FAILED: $failures check(s)"
  exit 1
fi
echo "MODEL PASSED"
