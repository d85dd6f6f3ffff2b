// QP reset scenarios of the vdl_rxo testbench

// Moves QP q to RESET and sets it up again with a new expected PSN, as two QP table writes in
// consecutive cycles. The second write brings a new RQ, or with keep_rq only the state, so the
// RQ keeps its base and size and restarts at index zero. The model forgets the old connection's
// receive WQEs, messages and completions. The old packets stay in the packet table, far outside
// the new window.
static void restart_qp(Bench& b, int q, uint64_t rq_base, uint32_t psn, bool keep_rq = false) {
  QpModel& m = b.qp[q];
  b.dut->rxp_rxo_pkt_valid = 0;
  b.dut->rxp_rxo_data_valid = 0;
  b.dut->ctx_rxo_rsp_valid = 0;
  b.dut->ctx_upd_valid = 0;
  b.dut->ctx_loss_rsp_valid = 0;
  b.dut->mpt_rxo_rsp_valid = 0;
  b.dut->dma_rxo_rwqe_rd_valid = 0;
  b.dut->dma_ctx_err_valid = 0;
  b.dut->host_rxo_db_valid = 0;
  b.dut->host_rxo_cqe_ready = 0;
  b.dut->sq_rxo_rdjob_free_valid = 0;
  b.dut->host_qp_wr_valid = 1;
  b.dut->host_qp_wr_qpn = q;
  b.dut->host_qp_wr_mask = 1 << MQ_STATE;
  for (int w = 0; w < 32; w++) b.dut->host_qp_wr_arg[w] = 0;
  b.tick();
  if (keep_rq) {
    b.dut->host_qp_wr_mask = 1 << MQ_STATE;
    b.dut->host_qp_wr_arg[MQ_ARG_STATE] = 3;
    b.dut->host_qp_wr_arg[MQ_ARG_RQ_LOG] = 1;
    b.tick();
    b.dut->host_qp_wr_valid = 0;
  } else {
    m.rq_base = rq_base;
    b.configure_qp(q);
  }
  m.epsn = psn;
  m.next_psn = psn;
  m.sr_msn = 0;
  m.pi = 0;
  m.next_cqe = 0;
  m.wqes.clear();
  m.sr_messages.clear();
  m.ahead.clear();
}

// Old-connection packets still in the receive path fall outside the new window, so a design
// that let them reach their op would see them dropped there as well. What the cases check is
// the placement of the new connection and the completions the QP shows after the reset.
static bool reset_case(Bench& b, const std::string& name) {
  if (name == "reset_rwqe") {
    // A SEND of the old connection waits 6,000 cycles for its receive WQE read when the QP is
    // reset and set up with a new RQ. The new connection's SEND for message 0 must land in the
    // new ring's first WQE and complete it, and nothing may be written to the old buffer.
    setup_qps(b, 1, 2);
    start(b);
    int region = b.add_region(b.qp[0].pd, dest_base(0), 0x100000, RIGHT_LOCAL_WRITE);
    uint32_t key = b.regions[region].key;
    b.rwqe_any_order = true;
    b.rwqe_slow_delay = 6000;
    b.post_wqe(0, dest_base(0), 2000, key);
    b.add_message(0, 2, 0, 0, 1500);
    b.ring(0);
    for (size_t i = 0; i < b.all_packets.size(); i++) b.to_send.push_back((int)i);
    for (int i = 0; i < 400; i++) b.step();
    CHECK(!b.rwqe_pending.empty(), "the old receive WQE read is not outstanding");

    restart_qp(b, 0, 0x70800000ull, 0x400000);
    b.rwqe_slow_delay = 0;
    size_t first = b.all_packets.size();
    b.post_wqe(0, dest_base(0) + 0x10000, 1500, key);
    b.post_wqe(0, dest_base(0) + 0x20000, 1500, key);
    b.ring(0);
    b.add_message(0, 2, 0, 0, 1000);
    for (size_t i = first; i < b.all_packets.size(); i++) b.to_send.push_back((int)i);
    for (int i = 0; i < 8000; i++) b.step();
    CHECK(b.rwqe_pending.empty(), "receive WQE reads still out");
    b.final_checks(b.run_to_completion(4));
    for (auto& byte : b.dut_mem)
      CHECK(byte.first >= translate(dest_base(0) + 0x10000) ||
                byte.first < translate(dest_base(0)),
            "write into the old ring's buffer at %llx", (unsigned long long)byte.first);
    return true;
  }
  if (name == "reset_keep_rq") {
    // QP 0 takes one SEND into the first of three receive WQEs and is set up again without an
    // RQ write. The new connection's SEND for message 0 first meets an empty RQ and gets RNR.
    // Once a WQE is posted again at index 0 the SEND must land in it and complete as index 0,
    // and nothing may be written to the old buffers after the reset.
    setup_qps(b, 1, 2);
    start(b);
    int region = b.add_region(b.qp[0].pd, dest_base(0), 0x100000, RIGHT_LOCAL_WRITE);
    uint32_t key = b.regions[region].key;
    for (int i = 0; i < 3; i++) b.post_wqe(0, dest_base(0) + 0x8000 * i, 2000, key);
    b.ring(0);
    b.add_message(0, 2, 0, 0, 1500);
    for (size_t i = 0; i < b.all_packets.size(); i++) b.to_send.push_back((int)i);
    for (int i = 0; i < 3000 && !b.quiet(); i++) b.step();
    for (int i = 0; i < 500; i++) b.step();
    CHECK(b.qp[0].next_cqe == 1, "the old SEND gave %u CQEs, expected 1", b.qp[0].next_cqe);
    auto old_bytes = b.dut_mem;

    restart_qp(b, 0, 0, 0x600000, true);
    size_t first = b.all_packets.size();
    b.add_message(0, 2, 0, 0, 1000);
    for (size_t i = first; i < b.all_packets.size(); i++) b.to_send.push_back((int)i);
    for (int i = 0; i < 3000 && !b.quiet(); i++) b.step();
    for (int i = 0; i < 300; i++) b.step();
    CHECK(b.qp[0].epsn == 0x600000, "the SEND was taken with no receive WQE posted after the reset");
    b.post_wqe(0, dest_base(0) + 0x40000, 1500, key);
    b.ring(0);
    b.final_checks(b.run_to_completion(4));
    for (auto& byte : b.dut_mem)
      CHECK(old_bytes.count(byte.first) || byte.first >= translate(dest_base(0) + 0x40000),
            "write into an old receive buffer at %llx after the reset", (unsigned long long)byte.first);
    return true;
  }
  if (name == "reset_record") {
    // QP 1's CQE waits at the host port while QP 0's SEND is placed and accepted, so QP 0's
    // record and its EPSN event are still inside when QP 0 is reset and set up with a new RQ.
    // No CQE of the old SEND may appear, and the new connection's first SEND completes index 0.
    setup_qps(b, 2, 2);
    start(b);
    std::vector<uint32_t> keys;
    for (int q = 0; q < 2; q++) {
      int region = b.add_region(b.qp[q].pd, dest_base(q), 0x100000, RIGHT_LOCAL_WRITE);
      keys.push_back(b.regions[region].key);
    }
    b.cqe_hold = true;
    b.post_wqe(1, dest_base(1), 300, keys[1]);
    b.add_message(1, 2, 0, 0, 200);
    b.ring(1);
    for (size_t i = 0; i < b.all_packets.size(); i++) b.to_send.push_back((int)i);
    for (int i = 0; i < 600 && !b.dut->rxo_host_cqe_valid; i++) b.step();
    CHECK(b.dut->rxo_host_cqe_valid && b.dut->rxo_host_cqe_qpn == 1,
          "QP 1's CQE is not waiting at the port");
    size_t first = b.all_packets.size();
    b.post_wqe(0, dest_base(0), 600, keys[0]);
    b.add_message(0, 2, 0, 0, 500);
    b.ring(0);
    for (size_t i = first; i < b.all_packets.size(); i++) b.to_send.push_back((int)i);
    for (int i = 0; i < 1500 && !b.quiet(); i++) b.step();
    for (int i = 0; i < 200; i++) b.step();
    CHECK(b.quiet() && b.qp[0].epsn == b.qp[0].next_psn, "QP 0's SEND was not accepted");

    restart_qp(b, 0, 0x70800000ull, 0x300000);
    b.cqe_hold = false;
    b.post_wqe(0, dest_base(0) + 0x10000, 1500, keys[0]);
    b.ring(0);
    for (int i = 0; i < 1000; i++) b.step();
    CHECK(b.qp[0].next_cqe == 0, "%u CQEs of QP 0 after its reset with no new message",
          b.qp[0].next_cqe);
    first = b.all_packets.size();
    b.add_message(0, 2, 0, 0, 1000);
    for (size_t i = first; i < b.all_packets.size(); i++) b.to_send.push_back((int)i);
    b.final_checks(b.run_to_completion(4));
    return true;
  }
  return false;
}
