// Message flows over one QP pair and the steps the top-level tests share
#pragma once

#include <functional>
#include <string>
#include <vector>

#include "tb_bench.h"
#include "vdl_regs.h"

namespace tb {

// Messages in one direction over one QP pair. For a READ the data moves the other way:
// src is then on the responder and dst in the requester's sink region.
struct Message {
  uint8_t opcode = VDL_WOP_WRITE;
  uint32_t length = 0;
  uint64_t src = 0;
  uint64_t dst = 0;
  uint32_t imm = 0;
  uint16_t sq_index = 0;
  bool posted = false;
  bool read() const { return opcode == VDL_WOP_READ; }
};

struct Flow {
  int from = 0;
  Buffer src, dst;     // sender's source, receiver's destination (WRITE, SEND)
  Buffer rsrc, sink;   // responder's source, requester's sink (READ)
  std::vector<Message> messages;
  size_t posted = 0;
  bool done() const { return posted == messages.size(); }
};

Flow make_flow(Bench& b, int from, size_t count, vdl::Rng rng);
void post_some(Bench& b, Flow& f, size_t limit);
void expect_memory(Bench& b, const Flow& f, const std::function<bool(size_t)>& exact);
bool drive_flows(Bench& b, std::vector<Flow*> flows, uint64_t limit);
void check_state(Bench& b, int side, uint32_t want);
void print_goodput(Bench& b, int side);
uint64_t qp_counter(Bench& b, int side, uint32_t slot, uint32_t event);

// Tests of tb_tests_prot.cpp and tb_tests_readloss.cpp; false when the name is not one of them
bool run_protection_test(const std::string& test, Bench& b, bool* ok);
bool run_readloss_test(const std::string& test, Bench& b, bool* ok);
// Tests of tb_tests_more.cpp
bool run_more_test(const std::string& test, Bench& b, bool* ok);
// Tests of tb_tests_err2.cpp
bool run_err2_test(const std::string& test, Bench& b, bool* ok);
// Tests of tb_tests_rdadmit.cpp
bool run_rdadmit_test(const std::string& test, Bench& b, bool* ok);
// Tests of tb_tests_iso.cpp
bool run_iso_test(const std::string& test, Bench& b, bool* ok);
// Tests of tb_tests_storm.cpp
bool run_storm_test(const std::string& test, Bench& b, bool* ok);
// Tests of tb_tests_share0.cpp
bool run_share0_test(const std::string& test, Bench& b, bool* ok);
// Tests of tb_tests_reset.cpp
bool run_reset_test(const std::string& test, Bench& b, bool* ok);
// Tests of tb_tests_ce.cpp
bool run_ce_test(const std::string& test, Bench& b, bool* ok);
// Tests of tb_tests_ring.cpp
bool run_ring_test(const std::string& test, Bench& b, bool* ok);
// Tests of tb_tests_rwqe.cpp
bool run_rwqe_test(const std::string& test, Bench& b, bool* ok);
// Tests of tb_tests_pgl.cpp
bool run_pgl_test(const std::string& test, Bench& b, bool* ok);
// Tests of tb_tests_resetaxi.cpp
bool run_resetaxi_test(const std::string& test, Bench& b, bool* ok);
// Tests of tb_tests_resetprot.cpp
bool run_resetprot_test(const std::string& test, Bench& b, bool* ok);
// Tests of tb_tests_share1.cpp
bool run_share1_test(const std::string& test, Bench& b, bool* ok);
// Tests of tb_tests_ce20.cpp
bool run_ce20_test(const std::string& test, Bench& b, bool* ok);
// Tests of tb_tests_away.cpp
bool run_away_test(const std::string& test, Bench& b, bool* ok);
// Tests of tb_tests_sharewrite.cpp
bool run_sharewrite_test(const std::string& test, Bench& b, bool* ok);

}  // namespace tb
