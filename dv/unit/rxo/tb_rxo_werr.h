// Placement write error scenarios of the vdl_rxo testbench

// One placement write of a SEND or WRITE with immediate gets SLVERR. The host writes each CQE
// only after its fence, so the failed message's CQE waits in vdl_rxo while the error travels to
// the context, and it must leave with FLUSH, as must every later receive CQE of that QP.
static bool write_error_case(Bench& b, const std::string& name) {
  if (name != "write_error" && name != "write_error_slow") return false;
  setup_qps(b, 3, 2);
  b.host_fence = true;
  if (name == "write_error_slow") b.err_update_delay = 400;
  start(b);
  traffic(b, 20, true, true, false, 6000);
  size_t bad = b.messages.size() / 2;
  while (b.messages[bad].kind == 0 || b.messages[bad].kind == 3 || b.messages[bad].len == 0)
    bad++;
  int bad_qp = b.messages[bad].qpn;
  b.fail_msg = {bad_qp, b.messages[bad].msn};
  b.schedule(2, 0, 0);
  b.run_to_completion(6);
  CHECK(b.err_taken == 1, "%ld write errors taken, expected 1", b.err_taken);
  CHECK(b.qp[bad_qp].flushed, "qp %d has no FLUSH CQE", bad_qp);
  b.qp[bad_qp].next_psn = b.qp[bad_qp].epsn;
  b.final_checks(true);
  std::printf("  write of qp %d msn %u failed, %u of its %zu receive WQEs completed\n", bad_qp,
              b.fail_msg.second, b.qp[bad_qp].next_cqe, b.qp[bad_qp].wqes.size());
  return true;
}
