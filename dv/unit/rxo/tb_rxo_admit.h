// READ job admission scenarios of the vdl_rxo testbench

// Three QPs with many READs each meet 32 jobs that are never freed while held. Once 8 or fewer
// jobs are free, a QP that already holds one is refused, so the held jobs beyond the first of
// each QP stay at 23 or fewer, and every refusal parks its NAK instead of queueing an ACK.
// Freeing the jobs then lets the resent requests run, each READ exactly once.
static bool admit_case(Bench& b, const std::string& name) {
  if (name != "read_share") return false;
  const int share_free = 8;
  b.jobs_total = 32;
  setup_qps(b, 3, 2);
  start(b);
  traffic(b, 90, false, false, true, 3000);
  b.schedule(0, 0, 0);
  b.job_hold = true;
  for (int i = 0; i < 6000; i++) b.step();
  std::set<int> holders(b.held_qpns.begin(), b.held_qpns.end());
  long held = (long)b.held_qpns.size();
  long extra = held - (long)holders.size();
  CHECK(held >= b.jobs_total - share_free, "only %ld jobs taken, the cap never applied", held);
  CHECK(extra <= b.jobs_total - share_free - 1,
        "%ld jobs held beyond the first of each QP while jobs were scarce", extra);
  CHECK(b.park_count > 0, "no refused READ request parked its NAK");
  std::printf("  %ld jobs held by %zu QPs, %ld refusals parked\n", held, holders.size(),
              b.park_count);
  b.job_hold = false;
  b.release_held();
  b.final_checks(b.run_to_completion(80));
  return true;
}
