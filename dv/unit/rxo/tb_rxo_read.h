// READ request scenarios of the vdl_rxo testbench

// READ requests that find every job slot taken still run their op, which NAKs them and leaves
// EPSN, so the resends from EPSN run each READ exactly once. Writes between them keep placing,
// and a resent READ request accepted while later ones of its QP were dropped asks for a NAK.
static bool read_case(Bench& b, const std::string& name) {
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
