// vdl_sq_cmpl testbench for READ completions after a failed response placement
#include <cstdint>
#include <cstdio>
#include <deque>
#include <memory>
#include <string>

#include "Vcmpl.h"
#include "verilated.h"

// Shared definitions the test needs, typed from the include files
namespace vdl {
const int NUM_QP = 1024;
const int MT_VALID = 0, MT_INDEX_LSB = 1, MT_FIRST_LSB = 17, MT_LAST_LSB = 41, MT_WOP_LSB = 65,
          MT_LEN_LSB = 67;
const int WOP_READ = 3, COP_READ = 3;
const int ST_OK = 0, ST_FLUSH = 1;
}  // namespace vdl

static long g_errors = 0;

#define CHECK(cond, ...)                                          \
  do {                                                            \
    if (!(cond)) {                                                \
      if (g_errors < 12) {                                        \
        std::printf("  mismatch at %s:%d: ", __FILE__, __LINE__); \
        std::printf(__VA_ARGS__);                                 \
        std::printf("\n");                                        \
      }                                                           \
      g_errors++;                                                 \
    }                                                             \
  } while (0)

template <size_t N>
static void put_bits(VlWide<N>& w, int lsb, int width, uint64_t value) {
  for (int i = 0; i < width; i++) {
    int bit = lsb + i;
    uint32_t mask = 1u << (bit % 32);
    if ((value >> i) & 1) w[bit / 32] |= mask;
    else w[bit / 32] &= ~mask;
  }
}

template <size_t N>
static void clear_wide(VlWide<N>& w) {
  for (size_t i = 0; i < N; i++) w[i] = 0;
}

struct Seen {
  int qpn;
  int index;
  int status;
};

class Bench {
 public:
  Bench() {
    ctx_ = std::make_unique<VerilatedContext>();
    dut_ = std::make_unique<Vcmpl>(ctx_.get());
  }

  int run();

 private:
  void idle();
  void step();
  void configure(int qpn);
  void start_read(int qpn, int index, uint32_t first, uint32_t last);
  void acknowledge(int qpn, uint32_t una);
  void fence(int qpn, uint32_t psn, uint32_t seq);
  void fail(int qpn);
  void wait(int cycles);
  bool expect(int qpn, int index, int status);

  std::unique_ptr<VerilatedContext> ctx_;
  std::unique_ptr<Vcmpl> dut_;
  long cycle_ = 0;
  uint32_t done_seq_ = 0;
  std::deque<Seen> seen_;
};

// Inputs at rest, and a host that takes a CQE only once its fence write has completed
void Bench::idle() {
  Vcmpl* d = dut_.get();
  d->sweep_active = 0;
  d->cfg_valid = 0;
  d->cfg_sq = 0;
  d->cq_valid = 0;
  d->msg_wr_valid = 0;
  d->entry_valid = 0;
  d->upd_valid = 0;
  clear_wide(d->error_vec);
  d->reset_valid = 0;
  d->dma_err_valid = 0;
  d->dma_err_ready = 0;
  d->dma_wr_done_seq = done_seq_;
  d->rdfence_valid = 0;
  d->flush_valid = 0;
  d->lookup_valid = 0;
  d->credit_ready = 1;
  d->flushed_ready = 1;
  uint16_t gap = uint16_t(done_seq_ - d->sq_host_cqe_fence - 1);
  d->host_sq_cqe_ready = d->sq_host_cqe_valid && !(gap & 0x8000);
}

void Bench::step() {
  Vcmpl* d = dut_.get();
  d->clk = 0;
  d->eval();
  uint16_t gap = uint16_t(done_seq_ - d->sq_host_cqe_fence - 1);
  d->host_sq_cqe_ready = d->sq_host_cqe_valid && !(gap & 0x8000);
  d->eval();
  if (d->sq_host_cqe_valid && d->host_sq_cqe_ready) {
    CHECK(d->sq_host_cqe_opcode == vdl::COP_READ, "opcode %d", d->sq_host_cqe_opcode);
    seen_.push_back({int(d->sq_host_cqe_qpn), int(d->sq_host_cqe_wqe_index), int(d->sq_host_cqe_status)});
  }
  d->clk = 1;
  d->eval();
  cycle_++;
  idle();
}

void Bench::wait(int cycles) {
  for (int i = 0; i < cycles; i++) step();
}

void Bench::configure(int qpn) {
  Vcmpl* d = dut_.get();
  d->cfg_valid = 1;
  d->cfg_sq = 1;
  d->cfg_qpn = qpn;
  d->cq_valid = 1;
  d->cq_qpn = qpn;
  d->cq_value = 2;
  step();
}

void Bench::start_read(int qpn, int index, uint32_t first, uint32_t last) {
  Vcmpl* d = dut_.get();
  d->msg_wr_valid = 1;
  d->msg_wr_qpn = qpn;
  clear_wide(d->msg_wr_data);
  put_bits(d->msg_wr_data, vdl::MT_VALID, 1, 1);
  put_bits(d->msg_wr_data, vdl::MT_INDEX_LSB, 16, index);
  put_bits(d->msg_wr_data, vdl::MT_FIRST_LSB, 24, first);
  put_bits(d->msg_wr_data, vdl::MT_LAST_LSB, 24, last);
  put_bits(d->msg_wr_data, vdl::MT_WOP_LSB, 2, vdl::WOP_READ);
  put_bits(d->msg_wr_data, vdl::MT_LEN_LSB, 32, 2048);
  step();
}

void Bench::acknowledge(int qpn, uint32_t una) {
  Vcmpl* d = dut_.get();
  d->upd_valid = 1;
  d->upd_qpn = qpn;
  d->upd_una = una;
  step();
}

void Bench::fence(int qpn, uint32_t psn, uint32_t seq) {
  Vcmpl* d = dut_.get();
  d->rdfence_valid = 1;
  d->rdfence_qpn = qpn;
  d->rdfence_psn = psn;
  d->rdfence_seq = seq;
  step();
}

// The context takes the error in the second cycle it is offered
void Bench::fail(int qpn) {
  Vcmpl* d = dut_.get();
  d->dma_err_valid = 1;
  d->dma_err_qpn = qpn;
  step();
  d->dma_err_valid = 1;
  d->dma_err_qpn = qpn;
  d->dma_err_ready = 1;
  step();
}

bool Bench::expect(int qpn, int index, int status) {
  for (auto it = seen_.begin(); it != seen_.end(); ++it) {
    if (it->qpn != qpn) continue;
    CHECK(it->index == index && it->status == status, "QP %d CQE index %d status %d, want index %d status %d",
          qpn, it->index, it->status, index, status);
    seen_.erase(it);
    return true;
  }
  CHECK(false, "no CQE for QP %d index %d by cycle %ld", qpn, index, cycle_);
  return false;
}

int Bench::run() {
  Vcmpl* d = dut_.get();
  idle();
  d->rst_n = 0;
  d->clk = 0;
  d->eval();
  d->clk = 1;
  d->eval();
  d->clk = 0;
  d->eval();
  d->rst_n = 1;
  step();

  // Init sweep
  for (int q = 0; q < vdl::NUM_QP; q++) {
    d->sweep_active = 1;
    d->sweep_qpn = q;
    step();
  }
  wait(8);

  // Two QPs with a READ each; the placement write of QP 5's response fails. The host takes
  // CQEs in queue order, so QP 9 completes first.
  done_seq_ = 4;
  configure(5);
  wait(4);
  configure(9);
  wait(4);
  start_read(9, 0, 0x20, 0x20);
  acknowledge(9, 0x21);
  fence(9, 0x20, 3);
  wait(40);
  expect(9, 0, vdl::ST_OK);

  start_read(5, 0, 0x10, 0x11);
  acknowledge(5, 0x12);
  fence(5, 0x11, 10);
  wait(40);
  CHECK(seen_.empty(), "QP 5 completed before its fence write");

  // The DMA releases its count past the failed write only after the take
  fail(5);
  done_seq_ = 12;
  wait(40);
  expect(5, 0, vdl::ST_FLUSH);

  // A later READ of the failed QP also completes with FLUSH
  start_read(5, 1, 0x12, 0x12);
  acknowledge(5, 0x13);
  fence(5, 0x12, 11);
  wait(40);
  expect(5, 1, vdl::ST_FLUSH);

  // Setting the SQ up again clears the mark
  configure(5);
  wait(4);
  start_read(5, 0, 0x40, 0x40);
  acknowledge(5, 0x41);
  fence(5, 0x40, 11);
  wait(40);
  expect(5, 0, vdl::ST_OK);

  // So does a move to RESET
  fail(9);
  d->reset_valid = 1;
  d->reset_qpn = 9;
  step();
  start_read(9, 1, 0x21, 0x21);
  acknowledge(9, 0x22);
  fence(9, 0x21, 11);
  wait(40);
  expect(9, 1, vdl::ST_OK);

  CHECK(seen_.empty(), "%zu CQEs more than expected", seen_.size());
  std::printf("%s rderr\n", g_errors ? "FAIL" : "PASS");
  return g_errors ? 1 : 0;
}

int main(int argc, char** argv) {
  Verilated::commandArgs(argc, argv);
  Bench bench;
  return bench.run();
}
