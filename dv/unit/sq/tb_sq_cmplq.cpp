// vdl_sq_cmpl testbench for send completions of one QP passing a READ of another that waits for its fence
#include <cstdint>
#include <cstdio>
#include <deque>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "Vcmpl.h"
#include "verilated.h"

// Shared definitions the test needs, typed from the include files
namespace vdl {
const int NUM_QP = 1024;
const int MT_VALID = 0, MT_INDEX_LSB = 1, MT_FIRST_LSB = 17, MT_LAST_LSB = 41, MT_WOP_LSB = 65,
          MT_LEN_LSB = 67;
const int WOP_SEND = 0, WOP_READ = 3;
const int COP_SEND = 0, COP_READ = 3;
const int ST_OK = 0;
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
  int opcode;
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
  void start(int qpn, int index, uint32_t first, uint32_t last, int wop);
  void acknowledge(int qpn, uint32_t una);
  void fence(int qpn, uint32_t psn, uint32_t seq);
  void wait(int cycles);
  bool fence_complete(uint16_t fence) const;
  bool take(int qpn, int index, int opcode);
  bool seen(int qpn) const;
  void random_mix();

  std::unique_ptr<VerilatedContext> ctx_;
  std::unique_ptr<Vcmpl> dut_;
  long cycle_ = 0;
  uint32_t done_seq_ = 0;
  bool host_stall_ = false;
  std::deque<Seen> seen_;
};

bool Bench::fence_complete(uint16_t fence) const {
  uint16_t gap = uint16_t(done_seq_ - fence - 1);
  return !(gap & 0x8000);
}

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
  d->host_sq_cqe_ready = d->sq_host_cqe_valid && fence_complete(d->sq_host_cqe_fence) && !host_stall_;
}

void Bench::step() {
  Vcmpl* d = dut_.get();
  d->clk = 0;
  d->eval();
  d->host_sq_cqe_ready = d->sq_host_cqe_valid && fence_complete(d->sq_host_cqe_fence) && !host_stall_;
  d->eval();
  if (d->sq_host_cqe_valid && d->host_sq_cqe_ready) {
    seen_.push_back({int(d->sq_host_cqe_qpn), int(d->sq_host_cqe_wqe_index), int(d->sq_host_cqe_opcode),
                     int(d->sq_host_cqe_status)});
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

void Bench::start(int qpn, int index, uint32_t first, uint32_t last, int wop) {
  Vcmpl* d = dut_.get();
  d->msg_wr_valid = 1;
  d->msg_wr_qpn = qpn;
  clear_wide(d->msg_wr_data);
  put_bits(d->msg_wr_data, vdl::MT_VALID, 1, 1);
  put_bits(d->msg_wr_data, vdl::MT_INDEX_LSB, 16, index);
  put_bits(d->msg_wr_data, vdl::MT_FIRST_LSB, 24, first);
  put_bits(d->msg_wr_data, vdl::MT_LAST_LSB, 24, last);
  put_bits(d->msg_wr_data, vdl::MT_WOP_LSB, 2, wop);
  put_bits(d->msg_wr_data, vdl::MT_LEN_LSB, 32, 1024);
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

// Takes the oldest CQE seen of a QP, which must be the one named
bool Bench::take(int qpn, int index, int opcode) {
  for (auto it = seen_.begin(); it != seen_.end(); ++it) {
    if (it->qpn != qpn) continue;
    CHECK(it->index == index && it->opcode == opcode && it->status == vdl::ST_OK,
          "QP %d CQE index %d opcode %d status %d, want index %d opcode %d", qpn, it->index, it->opcode,
          it->status, index, opcode);
    seen_.erase(it);
    return true;
  }
  CHECK(false, "no CQE for QP %d index %d by cycle %ld", qpn, index, cycle_);
  return false;
}

bool Bench::seen(int qpn) const {
  for (const Seen& s : seen_)
    if (s.qpn == qpn) return true;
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

  const int qp_a = 5, qp_b = 9, qp_c = 12;
  done_seq_ = 4;
  configure(qp_a);
  configure(qp_b);
  configure(qp_c);
  wait(4);

  // QP C's READ response is placed by write 8 and QP A's by write 10, and the host holds both
  // writes. A's READ is acknowledged first, then three SENDs of QP B, then C's READ.
  start(qp_c, 0, 0x50, 0x50, vdl::WOP_READ);
  fence(qp_c, 0x50, 8);
  start(qp_a, 0, 0x10, 0x11, vdl::WOP_READ);
  fence(qp_a, 0x11, 10);
  acknowledge(qp_a, 0x12);
  wait(10);
  for (int i = 0; i < 3; i++) start(qp_b, i, 0x30 + i, 0x30 + i, vdl::WOP_SEND);
  acknowledge(qp_b, 0x33);
  acknowledge(qp_c, 0x51);
  start(qp_a, 1, 0x12, 0x12, vdl::WOP_SEND);
  acknowledge(qp_a, 0x13);
  wait(60);

  // B's SENDs pass A's READ, and nothing of A leaves before its fence write
  for (int i = 0; i < 3; i++) take(qp_b, i, vdl::COP_SEND);
  CHECK(!seen(qp_a), "QP A completed before its fence write");
  CHECK(!seen(qp_c), "QP C completed before its fence write");

  // Write 8 completes: C's READ passes A's
  done_seq_ = 9;
  wait(40);
  take(qp_c, 0, vdl::COP_READ);
  CHECK(!seen(qp_a), "QP A completed before its fence write");

  // Write 10 completes: A's READ and then its SEND, in post order
  done_seq_ = 11;
  wait(40);
  take(qp_a, 0, vdl::COP_READ);
  take(qp_a, 1, vdl::COP_SEND);

  // Two READs whose responses carry the same fence number, the second one marked late
  const int qp_d = 20, qp_e = 21;
  configure(qp_d);
  configure(qp_e);
  wait(4);
  start(qp_d, 0, 0x70, 0x70, vdl::WOP_READ);
  start(qp_e, 0, 0x90, 0x90, vdl::WOP_READ);
  fence(qp_d, 0x70, 14);
  fence(qp_e, 0x90, 14);
  acknowledge(qp_d, 0x71);
  acknowledge(qp_e, 0x91);
  start(qp_b, 3, 0x33, 0x33, vdl::WOP_SEND);
  acknowledge(qp_b, 0x34);
  wait(40);
  take(qp_b, 3, vdl::COP_SEND);
  CHECK(!seen(qp_d) && !seen(qp_e), "a READ completed before its fence write");
  done_seq_ = 15;
  wait(40);
  take(qp_d, 0, vdl::COP_READ);
  take(qp_e, 0, vdl::COP_READ);

  CHECK(seen_.empty(), "%zu CQEs more than expected", seen_.size());
  random_mix();
  std::printf("%s cmplq\n", g_errors ? "FAIL" : "PASS");
  return g_errors ? 1 : 0;
}

// SENDs and READs on 32 QPs with placement writes held back at random, some responses without a
// write of their own, and a host that stalls at random. Every message must complete once, in
// post order per QP, and a READ only after its fence write.
void Bench::random_mix() {
  struct Message {
    int index;
    uint32_t first;
    uint32_t last;
    bool read;
    bool fenced;
    uint32_t fence;
  };
  struct Queue {
    int next_index = 0;
    uint32_t next_psn = 0;
    uint32_t una = 0;
    int acked = 0;
    int taken = 0;
    std::vector<Message> messages;
  };
  const int first_qpn = 100, num_qps = 32, per_qp = 60;
  std::mt19937 rng(7);
  std::vector<Queue> queues(num_qps);
  uint32_t write_seq = done_seq_ - 1;
  long reads = 0, repeats = 0;
  for (int q = 0; q < num_qps; q++) {
    configure(first_qpn + q);
    queues[q].next_psn = queues[q].una = 0x1000 * (q + 1);
  }
  wait(4);

  auto collect = [&]() {
    while (!seen_.empty()) {
      Seen cqe = seen_.front();
      seen_.pop_front();
      int q = cqe.qpn - first_qpn;
      if (q < 0 || q >= num_qps) {
        CHECK(false, "CQE of QP %d", cqe.qpn);
        continue;
      }
      Queue& queue = queues[q];
      if (queue.taken >= int(queue.messages.size())) {
        CHECK(false, "QP %d CQE index %d beyond its messages", cqe.qpn, cqe.index);
        continue;
      }
      const Message& message = queue.messages[queue.taken];
      CHECK(cqe.index == message.index && cqe.status == vdl::ST_OK &&
                cqe.opcode == (message.read ? vdl::COP_READ : vdl::COP_SEND),
            "QP %d CQE index %d opcode %d, want index %d", cqe.qpn, cqe.index, cqe.opcode, message.index);
      CHECK(!message.read || fence_complete(uint16_t(message.fence)), "QP %d READ %d taken before write %u",
            cqe.qpn, message.index, message.fence);
      queue.taken++;
    }
  };

  long budget = 400000;
  auto finished = [&]() {
    for (const Queue& queue : queues)
      if (queue.taken < per_qp) return false;
    return true;
  };
  while (!finished() && budget-- > 0) {
    Queue& queue = queues[rng() % num_qps];
    int q = int(&queue - &queues[0]);
    int qpn = first_qpn + q;
    int action = rng() % 8;
    bool room = queue.next_index - queue.taken < 16 && queue.next_index < per_qp;
    Message* oldest = queue.acked < int(queue.messages.size()) ? &queue.messages[queue.acked] : nullptr;
    Message* unfenced = nullptr;
    for (Message& message : queue.messages)
      if (message.read && !message.fenced) {
        unfenced = &message;
        break;
      }

    // Writes complete in bursts, with long holds between
    host_stall_ = rng() % 4 == 0;
    if (rng() % 64 == 0) {
      uint32_t open = write_seq + 1 - done_seq_;
      if (open) done_seq_ += 1 + rng() % open;
    }

    if (action <= 2 && room) {
      Message message;
      message.index = queue.next_index++;
      message.first = queue.next_psn;
      message.last = queue.next_psn + rng() % 3;
      message.read = rng() % 5 < 2;
      message.fenced = false;
      message.fence = 0;
      queue.next_psn = message.last + 1;
      queue.messages.push_back(message);
      reads += message.read;
      start(qpn, message.index, message.first, message.last, message.read ? vdl::WOP_READ : vdl::WOP_SEND);
    } else if (action <= 4 && unfenced) {
      // One response write per READ, or none for a response that places nothing
      bool repeat = rng() % 6 == 0;
      if (!repeat) write_seq++;
      repeats += repeat;
      unfenced->fenced = true;
      unfenced->fence = write_seq;
      fence(qpn, unfenced->last, write_seq);
    } else if (action <= 6 && oldest && (!oldest->read || oldest->fenced)) {
      queue.acked++;
      queue.una = oldest->last + 1;
      acknowledge(qpn, queue.una);
    } else {
      step();
    }
    collect();
  }

  host_stall_ = false;
  done_seq_ = write_seq + 1;
  wait(3000);
  collect();
  for (int q = 0; q < num_qps; q++)
    CHECK(queues[q].taken == per_qp, "QP %d completed %d of %d messages", first_qpn + q, queues[q].taken, per_qp);
  std::printf("random mix: %d QPs, %d messages, %ld READs, %ld responses without a write, %ld cycles\n", num_qps,
              num_qps * per_qp, reads, repeats, cycle_);
}

int main(int argc, char** argv) {
  Verilated::commandArgs(argc, argv);
  Bench bench;
  return bench.run();
}
