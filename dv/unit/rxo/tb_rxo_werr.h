// Placement write error scenarios of the vdl_rxo testbench

// One placement write of a SEND or WRITE with immediate gets SLVERR. The host writes each CQE
// only after its fence, so the failed message's CQE waits in vdl_rxo while the error travels to
// the context, and it must leave with FLUSH, as must every later receive CQE of that QP.
static bool write_error_case(Bench& b, const std::string& name) {
  if (name != "write_error" && name != "write_error_slow" && name != "write_error_reset")
    return false;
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
  if (name != "write_error_reset") return true;

  // RESET and INIT without a new RQ, so both RQ indices start again at zero, and then new
  // messages of a new connection, which must complete with OK from index 0
  QpModel& m = b.qp[bad_qp];
  b.dut->rxp_rxo_pkt_valid = 0;
  b.dut->rxp_rxo_data_valid = 0;
  b.dut->ctx_rxo_rsp_valid = 0;
  b.dut->ctx_upd_valid = 0;
  b.dut->mpt_rxo_rsp_valid = 0;
  b.dut->dma_rxo_rwqe_rd_valid = 0;
  b.dut->dma_ctx_err_valid = 0;
  b.dut->host_rxo_db_valid = 0;
  b.dut->host_rxo_cqe_ready = 0;
  b.dut->host_qp_wr_valid = 1;
  b.dut->host_qp_wr_qpn = bad_qp;
  b.dut->host_qp_wr_mask = 1 << MQ_STATE;
  for (int w = 0; w < 32; w++) b.dut->host_qp_wr_arg[w] = 0;
  b.tick();
  b.dut->host_qp_wr_arg[MQ_ARG_STATE] = 3;
  b.dut->host_qp_wr_mask = (1 << MQ_STATE) | (1 << MQ_BASIC);
  b.dut->host_qp_wr_arg[MQ_ARG_BASIC] = (uint32_t)m.mtu_code | ((uint32_t)m.cq << 16);
  b.dut->host_qp_wr_arg[MQ_ARG_PD] = m.pd;
  b.tick();
  b.dut->host_qp_wr_valid = 0;
  m.error = false;
  m.flushed = false;
  m.ahead.clear();
  m.pi = 0;
  m.next_cqe = 0;
  m.sr_msn = 0;
  m.wqes.clear();
  m.sr_messages.clear();
  b.error_at.erase(bad_qp);
  uint32_t before = m.next_cqe;
  size_t first = b.all_packets.size();
  int region = b.add_region(m.pd, dest_base(bad_qp) + 0x400000, 0x100000, RIGHT_LOCAL_WRITE);
  uint64_t cursor = dest_base(bad_qp) + 0x400000;
  for (int i = 0; i < 6; i++) {
    uint32_t len = (uint32_t)pick(1, 3000);
    b.post_wqe(bad_qp, cursor, len, b.regions[region].key);
    b.add_message(bad_qp, 2, 0, 0, len);
    cursor += len + pick(1, 200);
  }
  b.ring(bad_qp);
  for (size_t i = first; i < b.all_packets.size(); i++) b.to_send.push_back((int)i);
  b.final_checks(b.run_to_completion(10));
  CHECK(m.next_cqe == before + 6 && !m.flushed, "qp %d: %u CQEs after RESET, expected 6 with OK",
        bad_qp, m.next_cqe - before);
  return true;
}
