#!/usr/bin/env bash
# Build and run the vdl_sq unit tests from the repository root
set -u

out=build/sq
mkdir -p "$out"
coverage=()
[ "${COVERAGE:-0}" = 1 ] && coverage=(-f dv/unit/coverage.vc)
root=$PWD

tests=(one_qp mtu0 mtu1 mtu2 mtu3 mtu4 many_qps ring_wrap backpressure window retransmit error_flush error_flush_deep protection read read_window responses responses_busy responses_error reset rate go_back go_back_ack go_back_qps go_back_remark go_back_una rewrite rewrite_responses)

rm -rf "$out/obj"
sva=()
[ -f rtl/sva/sq_sva.f ] && sva=(-f rtl/sva/sq_sva.f)
if ! verilator --cc --exe --build -j "${JOBS:-$(nproc)}" --assert --x-assign unique --x-initial unique \
  --prefix Vdut -Wno-fatal "${coverage[@]}" -Irtl/include -f rtl/common.f -f rtl/sq/sq.f \
  "${sva[@]}" \
  --top-module vdl_sq --Mdir "$out/obj" -o tb_sq -CFLAGS "-O1" \
  dv/unit/sq/tb_sq.cpp >"$out/build.log" 2>&1; then
  tail -n 20 "$out/build.log"
  echo "0 passed, 1 failed"
  exit 1
fi

pids=()
for test in "${tests[@]}"; do
  "$out/obj/tb_sq" +test="$test" +verilator+rand+reset+2 +verilator+seed+5 >"$out/$test.log" 2>&1 &
  pids+=($!)
done

passed=0
failed=0
for i in "${!tests[@]}"; do
  if wait "${pids[$i]}"; then
    passed=$((passed + 1))
  else
    failed=$((failed + 1))
  fi
  tail -n 14 "$out/${tests[$i]}.log"
done

# WQE fetch alone, against a DMA model with host latency up to 1,000 cycles
fetch_tests=(fetch_deep fetch_mixed)
if verilator --cc --exe --build -j "${JOBS:-$(nproc)}" --assert --x-assign unique --x-initial unique \
  --prefix Vfetch -Wno-fatal -Irtl/include -f rtl/common.f rtl/sq/vdl_sq_fetch.v \
  --top-module vdl_sq_fetch --Mdir "$out/fetch_obj" -o tb_sq_fetch -CFLAGS "-O1" \
  dv/unit/sq/tb_sq_fetch.cpp >"$out/fetch_build.log" 2>&1; then
  for test in "${fetch_tests[@]}"; do
    if "$out/fetch_obj/tb_sq_fetch" +test="$test" +verilator+rand+reset+2 +verilator+seed+5 \
      >"$out/$test.log" 2>&1; then
      passed=$((passed + 1))
    else
      failed=$((failed + 1))
    fi
    tail -n 4 "$out/$test.log"
  done
else
  tail -n 20 "$out/fetch_build.log"
  failed=$((failed + ${#fetch_tests[@]}))
fi

# READ-response jobs across a reset of their QP
rm -rf "$out/rdreset_obj"
if verilator --cc --exe --build -j 2 --assert --x-assign unique --x-initial unique \
  --prefix Vrdreset -Wno-fatal "${coverage[@]}" -Irtl/include -f rtl/common.f -f rtl/sq/sq.f \
  "${sva[@]}" \
  --top-module vdl_sq --Mdir "$out/rdreset_obj" -o tb_sq_rdreset -CFLAGS "-O1" \
  dv/unit/sq/tb_sq_rdreset.cpp >"$out/rdreset_build.log" 2>&1; then
  if "$out/rdreset_obj/tb_sq_rdreset" +verilator+rand+reset+2 +verilator+seed+5 \
    >"$out/rdreset.log" 2>&1; then
    passed=$((passed + 1))
  else
    failed=$((failed + 1))
  fi
  tail -n 14 "$out/rdreset.log"
else
  tail -n 20 "$out/rdreset_build.log"
  failed=$((failed + 1))
fi

# READ responses whose source check fails after the request was accepted
rm -rf "$out/rdnak_obj"
if verilator --cc --exe --build -j 2 --assert --x-assign unique --x-initial unique \
  --prefix Vrdnak -Wno-fatal "${coverage[@]}" -Irtl/include -f rtl/common.f -f rtl/sq/sq.f \
  "${sva[@]}" \
  --top-module vdl_sq --Mdir "$out/rdnak_obj" -o tb_sq_rdnak -CFLAGS "-O1" \
  dv/unit/sq/tb_sq_rdnak.cpp >"$out/rdnak_build.log" 2>&1; then
  for test in past_end rewrite axi; do
    if "$out/rdnak_obj/tb_sq_rdnak" +test="$test" +verilator+rand+reset+2 +verilator+seed+5 \
      >"$out/rdnak_$test.log" 2>&1; then
      passed=$((passed + 1))
    else
      failed=$((failed + 1))
    fi
    tail -n 14 "$out/rdnak_$test.log"
  done
else
  tail -n 20 "$out/rdnak_build.log"
  failed=$((failed + 3))
fi

# READ-response jobs of a QP set up again while a reservation is open, and of a region
# rewritten while the QP is held in RTR
rm -rf "$out/rdgen_obj"
if verilator --cc --exe --build -j 2 --assert --x-assign unique --x-initial unique \
  --prefix Vrdgen -Wno-fatal "${coverage[@]}" -Irtl/include -f rtl/common.f -f rtl/sq/sq.f \
  "${sva[@]}" \
  --top-module vdl_sq --Mdir "$out/rdgen_obj" -o tb_sq_rdgen -CFLAGS "-O1" \
  dv/unit/sq/tb_sq_rdgen.cpp >"$out/rdgen_build.log" 2>&1; then
  for test in reopen rewrite; do
    if "$out/rdgen_obj/tb_sq_rdgen" +test="$test" +verilator+rand+reset+2 +verilator+seed+5 \
      >"$out/rdgen_$test.log" 2>&1; then
      passed=$((passed + 1))
    else
      failed=$((failed + 1))
    fi
    tail -n 14 "$out/rdgen_$test.log"
  done
else
  tail -n 20 "$out/rdgen_build.log"
  failed=$((failed + 2))
fi

# READ completions after a failed response placement, against vdl_sq_cmpl alone
rm -rf "$out/rderr_obj"
if verilator --cc --exe --build -j 2 --assert --x-assign unique --x-initial unique \
  --prefix Vrderr -Wno-fatal "${coverage[@]}" -Irtl/include -Irtl/sq -f rtl/common.f \
  rtl/sq/vdl_sq_cmpl.v rtl/sva/vdl_sq_cmpl_sva.sv \
  --top-module vdl_sq_cmpl --Mdir "$out/rderr_obj" -o tb_sq_rderr -CFLAGS "-O1" \
  dv/unit/sq/tb_sq_rderr.cpp >"$out/rderr_build.log" 2>&1; then
  if "$out/rderr_obj/tb_sq_rderr" +verilator+rand+reset+2 +verilator+seed+5 \
    >"$out/rderr.log" 2>&1; then
    passed=$((passed + 1))
  else
    failed=$((failed + 1))
  fi
  tail -n 14 "$out/rderr.log"
else
  tail -n 20 "$out/rderr_build.log"
  failed=$((failed + 1))
fi

# Send completions of one QP passing a READ of another that waits for its fence
rm -rf "$out/cmplq_obj"
if verilator --cc --exe --build -j 2 --assert --x-assign unique --x-initial unique \
  --prefix Vcmplq -Wno-fatal "${coverage[@]}" -Irtl/include -Irtl/sq -f rtl/common.f \
  rtl/sq/vdl_sq_cmpl.v rtl/sva/vdl_sq_cmpl_sva.sv \
  --top-module vdl_sq_cmpl --Mdir "$out/cmplq_obj" -o tb_sq_cmplq -CFLAGS "-O1" \
  dv/unit/sq/tb_sq_cmplq.cpp >"$out/cmplq_build.log" 2>&1; then
  if "$out/cmplq_obj/tb_sq_cmplq" +verilator+rand+reset+2 +verilator+seed+5 \
    >"$out/cmplq.log" 2>&1; then
    passed=$((passed + 1))
  else
    failed=$((failed + 1))
  fi
  tail -n 14 "$out/cmplq.log"
else
  tail -n 20 "$out/cmplq_build.log"
  failed=$((failed + 1))
fi

# vdl_sq with the real scheduler: byte shares of QPs with different MTUs in a class. A case
# listed in dv/tests/known_issues.txt that fails is reported as known, as in the top-level suite.
rm -rf "$out/share_sched_obj" "$out/share_obj"
if verilator --cc --build -j 2 --assert --x-assign unique --x-initial unique \
  --prefix Vsched -Wno-fatal -Irtl/include -f rtl/common.f -f rtl/sched/sched.f \
  -f rtl/sva/sched_sva.f --top-module vdl_sched --Mdir "$out/share_sched_obj" \
  -CFLAGS "-O1" >"$out/share_build.log" 2>&1 &&
  verilator --cc --exe --build -j 2 --assert --x-assign unique --x-initial unique \
    --prefix Vdut -Wno-fatal -Irtl/include -f rtl/common.f -f rtl/sq/sq.f "${sva[@]}" \
    --top-module vdl_sq --Mdir "$out/share_obj" -o tb_sq_share \
    -CFLAGS "-O1 -I$root/$out/share_sched_obj" -LDFLAGS "$root/$out/share_sched_obj/libVsched.a" \
    dv/unit/sq/tb_sq_share.cpp >>"$out/share_build.log" 2>&1; then
  for test in share_mtus share_mtus_alone share_pair share_three share_small_mtu share_small_mtu_slow \
    share_1024; do
    if "$out/share_obj/tb_sq_share" +test="$test" +verilator+rand+reset+2 +verilator+seed+5 \
      >"$out/$test.log" 2>&1; then
      passed=$((passed + 1))
    elif grep -q "^$test " dv/tests/known_issues.txt; then
      echo "KNOWN $test: $(grep "^$test " dv/tests/known_issues.txt | sed "s/^$test *//")"
    else
      failed=$((failed + 1))
    fi
    tail -n 14 "$out/$test.log"
  done
else
  tail -n 20 "$out/share_build.log"
  failed=$((failed + 7))
fi

echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]
