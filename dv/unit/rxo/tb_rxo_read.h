// READ request scenarios of the vdl_rxo testbench

// READ requests that find every job slot taken still run their op, which NAKs them and leaves
// EPSN, so the resends from EPSN run each READ exactly once. Writes between them keep placing,
// and a resent READ request accepted while later ones of its QP were dropped asks for a NAK.
// Two copies of every READ response, the second right behind the first or 1 to 10 cycles
// later. Each result of a report moves UNA past its response only 1 to 16 cycles after the
// report, as the context does, so the second copy enters placement while the window it reads
// still awaits its PSN. The first copy to be placed is the only one that writes, and the other
// is dropped as a duplicate.
static void read_copies(Bench& b) {
  setup_qps(b, 2, 2);
  start(b);
  b.report_moves_una = true;
  b.report_delay_min = 1;
  b.report_delay_max = 16;
  const int count = 40;
  for (int q = 0; q < b.num_qp; q++) {
    b.qp[q].una = (uint32_t)pick(0, PSN_MASK);
    b.qp[q].sent = (b.qp[q].una + count) & PSN_MASK;
    b.upd_queue.push_back({q, false});
  }
  for (int i = 0; i < 40; i++) b.step();
  std::vector<uint32_t> offset(b.num_qp);
  std::vector<int> region(b.num_qp);
  for (int q = 0; q < b.num_qp; q++) {
    region[q] = b.add_region(b.qp[q].pd, dest_base(q) + 0xC00000, 0x200000, RIGHT_LOCAL_WRITE);
    offset[q] = (uint32_t)pick(0, 5000);
  }
  for (int i = 0; i < count; i++) {
    for (int q = 0; q < b.num_qp; q++) {
      uint32_t len = (uint32_t)pick(1, 600);
      int id = b.add_read_response(q, dest_base(q) + 0xC00000, b.regions[region[q]].key,
                                   offset[q], len, b.qp[q].una + i);
      const Packet& p = b.read_responses[id];
      b.expect_placement(-1 - id, p.raddr + p.offset);
      b.rdresp_expect.insert({p.qpn, p.psn});
      b.late_dropped++;
      offset[q] += len + (uint32_t)pick(1, 100);
      b.to_send.push_back(-1 - id);
      int gap = (int)pick(0, 10);
      if (gap > 0) b.to_send.push_back(SEND_IDLE - gap);
      b.to_send.push_back(-1 - id);
    }
  }
  b.final_checks(b.run_to_completion(4));
  long duplicates = b.drop_by_id[EVT_DROP_BASE + DROP_DUPLICATE];
  CHECK(duplicates == b.late_dropped, "%ld second copies, %ld DUPLICATE drops", b.late_dropped,
        duplicates);
}

static bool read_case(Bench& b, const std::string& name) {
  if (name == "read_copies") {
    read_copies(b);
    return true;
  }
  if (name != "read_no_job") return false;
  setup_qps(b, 3, 2);
  start(b);
  traffic(b, 30, false, false, true, 6000);
  b.schedule(2, 0, 0);
  b.job_hold = true;
  for (int i = 0; i < 4000; i++) b.step();
  CHECK(b.no_job_naks > 0, "no READ request found the job slots taken");
  b.job_hold = false;
  b.release_held();
  b.final_checks(b.run_to_completion(80));
  CHECK(b.next_naks > 0, "no resent READ request asked for the next one");
  std::printf("  %ld READ requests NAKed for want of a job slot, %ld resent ones asked for the next\n",
              b.no_job_naks, b.next_naks);
  return true;
}
