// vdl_dma cases for the return order: by-tag return and ARIDs freed at their last beat
#ifndef TB_DMA_ORDER_H
#define TB_DMA_ORDER_H

// Far from any address that pick_addr makes
constexpr uint64_t kSlowBase = 0x0000510400000000ull;

void add_order_tests(std::vector<Config>& tests) {
  Config c;

  // The first receive WQE and page-list reads take 20,000 extra cycles, as a ring in slow host
  // memory would. Every later read of those clients must come back within the normal latency
  // and the return margin, so a slow read holds back nothing but itself.
  c = Config();
  c.name = "tag_slow_read";
  c.seed = 91;
  c.cycles = 24000;
  c.latency_min = 20;
  c.latency_max = 200;
  c.rd_rate[0] = c.rd_rate[1] = 0.3;
  c.rd_rate[2] = c.rd_rate[3] = 0.1;
  c.wr_rate[0] = c.wr_rate[1] = 0.1;
  c.rd_ready = 0.9;
  c.slow_low = kSlowBase;
  c.slow_high = kSlowBase + (1ull << 20);
  c.slow_extra = 20000;
  c.slow_count = 1;
  c.max_tag_cycles = 200 + 300;
  c.min_passed = 1000;
  tests.push_back(c);

  // A slow by-tag read that fails, while the context takes error reports slowly: the failed
  // read still waits for its report and the others pass it.
  c = Config();
  c.name = "tag_slow_error";
  c.seed = 93;
  c.cycles = 16000;
  c.latency_max = 100;
  c.rd_rate[0] = c.rd_rate[1] = 0.2;
  c.rd_rate[2] = c.rd_rate[3] = 0.2;
  c.wr_rate[0] = c.wr_rate[1] = 0.05;
  c.err_ready = 0.01;
  c.rd_err_permille = 50;
  c.slow_low = kSlowBase;
  c.slow_high = kSlowBase + (1ull << 20);
  c.slow_extra = 5000;
  c.slow_count = 3;
  c.min_passed = 500;
  tests.push_back(c);

  // Every client at full rate: complete by-tag reads must not wait long behind entries that
  // keep completing, as they would if the lowest complete entry always went first.
  c = Config();
  c.name = "tag_fair_return";
  c.seed = 97;
  c.cycles = 20000;
  c.rd_rate[0] = c.rd_rate[1] = c.rd_rate[2] = c.rd_rate[3] = 1.0;
  c.wr_rate[0] = c.wr_rate[1] = 1.0;
  c.max_tag_cycles = 500;
  tests.push_back(c);

  // Clients that take their data slowly keep more requests pending than they have ARIDs,
  // which is only possible when an ARID is freed by its last beat.
  c = Config();
  c.name = "arid_free_at_last_beat";
  c.seed = 95;
  c.cycles = 20000;
  c.latency_min = 20;
  c.latency_max = 100;
  c.rd_rate[0] = c.rd_rate[1] = c.rd_rate[2] = c.rd_rate[3] = 1.0;
  c.wr_rate[0] = c.wr_rate[1] = 0.0;
  c.rd_ready = 0.2;
  c.length_mode = 2;
  c.min_pending[0] = 30;
  c.min_pending[1] = 40;
  c.min_pending[2] = 8;
  tests.push_back(c);
}

#endif
