// Unit testbench for vdl_loss: ACK requests, builds, received ACKs and the RTT estimate against
// a reference model, with a stand-in context that answers with scripted results
#include <algorithm>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <deque>
#include <memory>
#include <random>
#include <set>
#include <string>
#include <vector>

#include "Vvdl_loss.h"
#include "verilated.h"
#include "vdl_consts.h"

static std::unique_ptr<VerilatedContext> context;

struct Case {
    std::string name;
    uint64_t seed;
    int cycles;
    int qps;             // QPs in use
    int tick;            // cycles per tick
    int tick_change;     // tick length from the middle of the run, 0 for none
    int rto_min, rto_max, rto_init;
    double push_rate;    // ACK requests per cycle from each source
    double frame_rate;   // received ACKs and READ responses per cycle
    double grant_rate;
    double txb_ready;
    int resets;
    double qp_reset_rate;
    bool reads_only = false;  // no ACKs arrive, so every RTT sample comes from a READ response
    double ctx_share = 0.0;   // share of the first source's requests that come from the context
    double park_share = 0.0;  // share of vdl_rxo's requests parked for a READ job
    double free_rate = 0.0;   // READ jobs freed per cycle
    double return_rate = 0.0; // job reservations handed back per cycle, which free no job
};

// Wide port helpers
template <class W>
static void put(W& w, int lsb, int width, uint64_t v) {
    for (int i = 0; i < width; i++) {
        int b = lsb + i;
        uint32_t bit = 1u << (b % 32);
        if ((v >> i) & 1)
            w[b / 32] |= bit;
        else
            w[b / 32] &= ~bit;
    }
}
template <class W>
static uint64_t get(const W& w, int lsb, int width) {
    uint64_t v = 0;
    for (int i = 0; i < width; i++) {
        int b = lsb + i;
        if ((w[b / 32] >> (b % 32)) & 1) v |= uint64_t(1) << i;
    }
    return v;
}

struct Sack {
    uint32_t w[4] = {0, 0, 0, 0};
    bool operator==(const Sack& o) const {
        return w[0] == o.w[0] && w[1] == o.w[1] && w[2] == o.w[2] && w[3] == o.w[3];
    }
};

struct Frame {
    int qpn, opcode, syndrome;
    uint32_t psn, msn, echo;
    Sack sack;
    int cls;
};

struct Received {   // an ACK or NAK from the wire, or a placed READ response
    bool rdresp;
    int qpn;
    bool nak;
    int syndrome;
    uint32_t psn, msn, echo;
    Sack sack;
};

struct Pending {    // an op inside the stand-in context
    uint64_t at;
    int qpn, op;
    uint32_t echo;
};

struct Mark {       // a retransmission mark for the counters, with its cause
    uint64_t at;
    int qpn, cause;
};

struct Command {
    int qpn, cmd, ticks;
};

struct Estimate {
    bool has = false;
    uint32_t srtt8 = 0, rttvar4 = 0;
};

class Bench {
  public:
    explicit Bench(const Case& c) : cfg(c), rng(c.seed), top(new Vvdl_loss(context.get())) {}
    ~Bench() { top->final(); }
    int run();

  private:
    Case cfg;
    std::mt19937_64 rng;
    std::unique_ptr<Vvdl_loss> top;
    uint64_t cycle = 0;
    uint32_t now = 0;
    int tick_len = 0;
    int tick_phase = 0;
    uint64_t tick_changed_at = 0;
    uint64_t samples_from = 0;     // the unit knows the tick length from here
    bool init_done = false;
    uint64_t first_cycle = 0;
    std::vector<int> qpns;
    std::set<int> queued;          // QPs with an ACK request not yet built
    std::deque<int> from_rxo, from_tmr, from_park;
    long parks = 0, park_builds = 0, wake_credits = 0;
    std::deque<Frame> expect_frames;
    std::deque<Received> offered_pkt, offered_rdresp;
    std::deque<Received> sent;     // requests of received frames, in the order taken
    std::deque<Pending> pipe;
    std::deque<Command> expect_cmds;
    std::deque<Mark> expect_marks;
    std::vector<Estimate> est;
    std::vector<uint64_t> busy_until;
    int builds_open = 0;
    int ctx_pushes = 0;
    int errors = 0, checks = 0, frames = 0, commands = 0, samples = 0;

    uint32_t rnd(uint32_t n) { return n ? uint32_t(rng() % n) : 0; }
    bool chance(double p) { return std::uniform_real_distribution<double>(0, 1)(rng) < p; }
    void fail(const char* what, long a = 0, long b = 0) {
        if (errors < 12)
            printf("  %s: %s (%ld, %ld) at cycle %llu\n", cfg.name.c_str(), what, a, b,
                   (unsigned long long)cycle);
        errors++;
    }
    Sack random_sack() {
        Sack s;
        for (uint32_t& x : s.w) x = chance(0.3) ? 0 : uint32_t(rng());
        return s;
    }
    int pick_qpn() { return qpns[rnd(qpns.size())]; }
    int index_of(int qpn) const {
        for (size_t i = 0; i < qpns.size(); i++)
            if (qpns[i] == qpn) return int(i);
        return -1;
    }

    void reset_model();
    void drive();
    void sample();
    void respond();
    void step();
    uint32_t rto_of(const Estimate& e) const {
        if (!e.has) return cfg.rto_init;
        uint32_t sum = (e.srtt8 >> 3) + e.rttvar4;
        if (sum < uint32_t(cfg.rto_min)) return cfg.rto_min;
        if (sum > uint32_t(cfg.rto_max)) return cfg.rto_max;
        return sum;
    }
};

void Bench::reset_model() {
    queued.clear();
    from_rxo.clear();
    from_tmr.clear();
    from_park.clear();
    park_builds = wake_credits = 0;
    expect_frames.clear();
    offered_pkt.clear();
    offered_rdresp.clear();
    sent.clear();
    pipe.clear();
    expect_cmds.clear();
    expect_marks.clear();
    for (Estimate& e : est) e = Estimate();
    builds_open = 0;
}

// Inputs for the next edge
void Bench::drive() {
    top->rxo_loss_ackq_valid = 0;
    top->tmr_loss_ackq_valid = 0;
    top->ctx_loss_ackq_valid = 0;
    top->rxo_loss_park_valid = 0;
    top->rxo_loss_park_qpn = 0;
    top->rxo_loss_job_freed = 0;
    top->rxo_loss_job_released = 0;
    top->sched_loss_ack_grant = 0;
    top->host_qp_wr_valid = 0;
    top->ctx_loss_rsp_valid = 0;

    // Time base
    top->tmr_now_ts = now;
    top->tmr_tick = tick_phase == 0;

    if (!init_done) return;

    // ACK requests, each QP at most once until it is built. The first cycle after the sweep
    // always carries one from each source.
    for (int source = 0; source < 2; source++) {
        if (cycle != first_cycle && !chance(cfg.push_rate)) continue;
        int qpn = pick_qpn();
        if (queued.count(qpn)) continue;
        queued.insert(qpn);
        if (source == 0 && cfg.ctx_share > 0 && chance(cfg.ctx_share)) {
            // A NAK recorded by an error op shares vdl_rxo's place in the order
            top->ctx_loss_ackq_valid = 1;
            top->ctx_loss_ackq_qpn = qpn;
            from_rxo.push_back(qpn);
            ctx_pushes++;
        } else if (source == 0 && cfg.park_share > 0 && chance(cfg.park_share)) {
            // A READ request refused for want of a job waits for a freed one
            top->rxo_loss_park_valid = 1;
            top->rxo_loss_park_qpn = qpn;
            from_park.push_back(qpn);
            parks++;
        } else if (source == 0) {
            top->rxo_loss_ackq_valid = 1;
            top->rxo_loss_ackq_qpn = qpn;
            from_rxo.push_back(qpn);
        } else {
            top->tmr_loss_ackq_valid = 1;
            top->tmr_loss_ackq_qpn = qpn;
            from_tmr.push_back(qpn);
        }
    }

    // Freed READ jobs release parked QPs one each, and returned reservations release none
    if (cfg.free_rate > 0 && chance(cfg.free_rate)) {
        top->rxo_loss_job_freed = 1;
        wake_credits++;
    }
    if (cfg.return_rate > 0 && chance(cfg.return_rate)) top->rxo_loss_job_released = 1;

    // ACK slots
    if (top->loss_sched_ack_req && chance(cfg.grant_rate)) top->sched_loss_ack_grant = 1;

    // Received frames, held until taken
    if (offered_pkt.empty() && !cfg.reads_only && chance(cfg.frame_rate)) {
        Received r;
        r.rdresp = false;
        r.qpn = pick_qpn();
        r.nak = chance(0.2);
        r.syndrome = r.nak ? 1 + rnd(4) : 0;
        r.psn = rnd(1u << 24);
        r.msn = rnd(1u << 24);
        uint32_t age = chance(0.05) ? rnd(1u << 28) : rnd(40000);
        r.echo = chance(0.1) ? 0 : now - age;
        r.sack = random_sack();
        offered_pkt.push_back(r);
    }
    if (offered_rdresp.empty() && chance(cfg.frame_rate / 2)) {
        Received r = {};
        r.rdresp = true;
        r.qpn = pick_qpn();
        r.psn = rnd(1u << 24);
        r.echo = chance(0.1) ? 0 : now - rnd(40000);
        offered_rdresp.push_back(r);
    }
    top->rxp_loss_pkt_valid = !offered_pkt.empty();
    if (!offered_pkt.empty()) {
        const Received& r = offered_pkt.front();
        top->rxp_loss_pkt_qpn = r.qpn;
        top->rxp_loss_pkt_opcode = r.nak ? VDL_OPC_NAK : VDL_OPC_ACK;
        top->rxp_loss_pkt_syndrome = r.syndrome;
        top->rxp_loss_pkt_psn = r.psn;
        top->rxp_loss_pkt_msn = r.msn;
        top->rxp_loss_pkt_echo_ts = r.echo;
        for (int w = 0; w < 4; w++) top->rxp_loss_pkt_sack[w] = r.sack.w[w];
    }
    top->rxo_loss_rdresp_valid = !offered_rdresp.empty();
    if (!offered_rdresp.empty()) {
        top->rxo_loss_rdresp_qpn = offered_rdresp.front().qpn;
        top->rxo_loss_rdresp_psn = offered_rdresp.front().psn;
        top->rxo_loss_rdresp_echo_ts = offered_rdresp.front().echo;
    }

    // QP resets, only on a QP with nothing in flight
    if (chance(cfg.qp_reset_rate)) {
        int qpn = pick_qpn();
        int n = index_of(qpn);
        bool idle = cycle > busy_until[n];
        for (const Pending& p : pipe) idle = idle && p.qpn != qpn;
        for (const Received& r : sent) idle = idle && r.qpn != qpn;
        if (idle) {
            top->host_qp_wr_valid = 1;
            top->host_qp_wr_qpn = qpn;
            top->host_qp_wr_mask = chance(0.8) ? 1u << VDL_MQ_STATE : 0x7E;
            for (int w = 0; w < 32; w++) top->host_qp_wr_arg[w] = rng();
            uint32_t state = chance(0.6) ? VDL_QPS_RESET : rnd(5);
            top->host_qp_wr_arg[VDL_MQ_ARG_STATE] = state;
            if ((top->host_qp_wr_mask & (1u << VDL_MQ_STATE)) && state == VDL_QPS_RESET)
                est[n] = Estimate();
        }
    }

    respond();
}

// Results of the stand-in context, in request order
void Bench::respond() {
    if (pipe.empty() || pipe.front().at > cycle) return;
    Pending p = pipe.front();
    pipe.pop_front();
    top->ctx_loss_rsp_valid = 1;
    top->ctx_loss_rsp_qpn = p.qpn;
    top->ctx_loss_rsp_op = p.op;
    top->ctx_loss_rsp_ok = rnd(2);
    top->ctx_loss_rsp_tag = rnd(256);
    for (int w = 0; w < 8; w++) top->ctx_loss_rsp_res[w] = rng();

    if (p.op == VDL_OP_ACK_BUILD) {
        builds_open--;
        queued.erase(p.qpn);
        int kind = chance(0.1) ? VDL_ACKK_NONE : chance(0.75) ? VDL_ACKK_ACK : VDL_ACKK_NAK;
        put(top->ctx_loss_rsp_res, VDL_R_AB_KIND_LSB, VDL_ACKK_W, kind);
        if (kind != VDL_ACKK_NONE) {
            Frame f;
            f.qpn = p.qpn;
            f.opcode = kind == VDL_ACKK_NAK ? VDL_OPC_NAK : VDL_OPC_ACK;
            f.syndrome = kind == VDL_ACKK_NAK ? get(top->ctx_loss_rsp_res, VDL_R_AB_SYN_LSB, VDL_SYN_W)
                                              : VDL_SYN_NONE;
            f.psn = get(top->ctx_loss_rsp_res, VDL_R_AB_PSN_LSB, 24);
            f.msn = get(top->ctx_loss_rsp_res, VDL_R_AB_MSN_LSB, 24);
            f.echo = get(top->ctx_loss_rsp_res, VDL_R_AB_ECHO_TS_LSB, 32);
            f.cls = get(top->ctx_loss_rsp_res, VDL_R_AB_CLASS_LSB, VDL_CLASS_W);
            for (int w = 0; w < 4; w++)
                f.sack.w[w] = kind == VDL_ACKK_NAK ? 0
                                                   : get(top->ctx_loss_rsp_res, VDL_R_AB_SACK_LSB + 32 * w, 32);
            expect_frames.push_back(f);
        }
        return;
    }

    // ACK, NAK and READ response results
    int n = index_of(p.qpn);
    busy_until[n] = cycle + 12;
    bool to_error = chance(0.05);
    bool rnr = p.op == VDL_OP_ACK_NAK && chance(0.4);
    bool progress = p.op != VDL_OP_ACK_NAK && chance(0.7);
    bool all_acked = chance(0.3);
    bool rtt_valid = progress && p.echo != 0 && cycle >= samples_from && chance(0.8);
    uint32_t rnr_delay = rnd(1u << 16);
    put(top->ctx_loss_rsp_res, VDL_R_ACK_TO_ERROR, 1, to_error);
    put(top->ctx_loss_rsp_res, VDL_R_ACK_RNR, 1, rnr);
    put(top->ctx_loss_rsp_res, VDL_R_ACK_PROGRESS, 1, progress);
    put(top->ctx_loss_rsp_res, VDL_R_ACK_ALL_ACKED, 1, all_acked);
    put(top->ctx_loss_rsp_res, VDL_R_ACK_RTT_VALID, 1, rtt_valid);
    put(top->ctx_loss_rsp_res, VDL_R_ACK_RNR_DELAY_LSB, 16, rnr_delay);
    if (get(top->ctx_loss_rsp_res, VDL_R_ACK_RETX_SET, 1) || rnr)
        expect_marks.push_back({cycle + 1, p.qpn, int(get(top->ctx_loss_rsp_res, VDL_R_ACK_RETX_CAUSE_LSB, 2))});

    // Reference: RFC 6298 in integer form on whole ticks
    Estimate& e = est[n];
    if (rtt_valid && !to_error) {
        uint64_t cycles = uint32_t(now - p.echo);
        if (cycles > (1u << 26) - 1) cycles = (1u << 26) - 1;
        uint32_t r = uint32_t(std::min<uint64_t>(cycles / uint32_t(tick_len), 65535));
        if (!e.has) {
            e.srtt8 = r << 3;
            e.rttvar4 = r << 1;
            e.has = true;
        } else {
            uint32_t srtt = e.srtt8 >> 3;
            uint32_t dev = r >= srtt ? r - srtt : srtt - r;
            e.rttvar4 = e.rttvar4 - (e.rttvar4 >> 2) + dev;
            e.srtt8 = e.srtt8 - srtt + r;
        }
        samples++;
    }
    if (!to_error && (rnr || progress)) {
        Command c;
        c.qpn = p.qpn;
        c.cmd = rnr ? VDL_TMR_RNR : all_acked ? VDL_TMR_CANCEL : VDL_TMR_RESTART;
        c.ticks = rnr ? rnr_delay : rto_of(e);
        expect_cmds.push_back(c);
    }
}

// Outputs of this cycle, before the edge
void Bench::sample() {
    // Ready flags first, since the unit's own ready flags may follow them in the same cycle
    top->txb_loss_ack_ready = init_done && chance(cfg.txb_ready);
    bool ready = init_done && chance(0.7);
    top->ctx_loss_req_ready = ready;
    top->eval();

    // Frames to vdl_txb
    if (top->loss_txb_ack_valid && top->txb_loss_ack_ready) {
        checks++;
        frames++;
        if (expect_frames.empty()) {
            fail("unexpected frame", top->loss_txb_ack_qpn);
        } else {
            const Frame& f = expect_frames.front();
            Sack s;
            for (int w = 0; w < 4; w++) s.w[w] = top->loss_txb_ack_sack[w];
            if (int(top->loss_txb_ack_qpn) != f.qpn || int(top->loss_txb_ack_opcode) != f.opcode ||
                int(top->loss_txb_ack_syndrome) != f.syndrome || top->loss_txb_ack_psn != f.psn ||
                top->loss_txb_ack_msn != f.msn || top->loss_txb_ack_echo_ts != f.echo ||
                int(top->loss_txb_ack_class) != f.cls || !(s == f.sack))
                fail("frame contents", top->loss_txb_ack_qpn, f.qpn);
            expect_frames.pop_front();
        }
    }

    // Builds in flight never exceed the frame queue
    if (builds_open + int(expect_frames.size()) > 8) fail("builds beyond the frame queue", builds_open);

    // Requests on the ACK client
    if (top->loss_ctx_req_valid && ready) {
        checks++;
        int qpn = top->loss_ctx_req_qpn;
        int op = top->loss_ctx_req_op;
        uint32_t echo = 0;
        if (op == VDL_OP_ACK_BUILD) {
            bool ok = (!from_rxo.empty() && from_rxo.front() == qpn) ||
                      (!from_tmr.empty() && from_tmr.front() == qpn) ||
                      (!from_park.empty() && from_park.front() == qpn);
            if (!ok) fail("build out of order", qpn);
            if (!from_rxo.empty() && from_rxo.front() == qpn) {
                from_rxo.pop_front();
            } else if (!from_tmr.empty() && from_tmr.front() == qpn) {
                from_tmr.pop_front();
            } else if (!from_park.empty() && from_park.front() == qpn) {
                from_park.pop_front();
                park_builds++;
                if (park_builds > wake_credits) fail("parked QP built without a job back", qpn);
            }
        } else if (sent.empty()) {
            fail("request without a received frame", qpn, op);
        } else {
            Received r = sent.front();
            sent.pop_front();
            int want = r.rdresp ? VDL_OP_ACK_RDRESP : r.nak ? VDL_OP_ACK_NAK : VDL_OP_ACK_ACK;
            bool ok = qpn == r.qpn && op == want &&
                      get(top->loss_ctx_req_arg, VDL_A_ACK_PSN_LSB, 24) == r.psn &&
                      get(top->loss_ctx_req_arg, VDL_A_ACK_ECHO_TS_LSB, 32) == r.echo;
            echo = r.echo;
            if (!r.rdresp) {
                if (r.nak) ok = ok && get(top->loss_ctx_req_arg, VDL_A_ACK_SYN_LSB, 3) == uint32_t(r.syndrome);
                for (int w = 0; w < 4 && !r.nak; w++)
                    ok = ok && get(top->loss_ctx_req_arg, VDL_A_ACK_SACK_LSB + 32 * w, 32) == r.sack.w[w];
            }
            if (!ok) fail("ACK op operands", qpn, op);
        }
        pipe.push_back({cycle + 5 + (chance(0.2) ? 1 : 0), qpn, op, echo});
        if (pipe.size() > 1 && pipe[pipe.size() - 2].at > pipe.back().at)
            pipe.back().at = pipe[pipe.size() - 2].at;
    }

    // Frames taken from vdl_rxp and vdl_rxo
    if (top->rxp_loss_pkt_valid && top->loss_rxp_pkt_ready) {
        sent.push_back(offered_pkt.front());
        offered_pkt.pop_front();
    }
    if (top->rxo_loss_rdresp_valid && top->loss_rxo_rdresp_ready) {
        sent.push_back(offered_rdresp.front());
        offered_rdresp.pop_front();
    }
    if (top->sched_loss_ack_grant) builds_open++;

    // Marks for the retransmission counters, the cycle after their result
    if (top->loss_obs_mark_valid) {
        checks++;
        if (expect_marks.empty() || expect_marks.front().at != cycle) {
            fail("unexpected retransmission mark", top->loss_obs_mark_qpn, top->loss_obs_mark_cause);
        } else {
            const Mark& m = expect_marks.front();
            if (int(top->loss_obs_mark_qpn) != m.qpn || int(top->loss_obs_mark_cause) != m.cause)
                fail("retransmission mark qpn or cause", top->loss_obs_mark_qpn, top->loss_obs_mark_cause);
            expect_marks.pop_front();
        }
    } else if (top->rst_n && !expect_marks.empty() && expect_marks.front().at <= cycle) {
        fail("missing retransmission mark", expect_marks.front().qpn, expect_marks.front().cause);
        expect_marks.pop_front();
    }

    // Timer commands
    if (top->loss_tmr_valid) {
        checks++;
        commands++;
        if (expect_cmds.empty()) {
            fail("unexpected timer command", top->loss_tmr_qpn, top->loss_tmr_cmd);
        } else {
            const Command& c = expect_cmds.front();
            if (int(top->loss_tmr_qpn) != c.qpn || int(top->loss_tmr_cmd) != c.cmd ||
                int(top->loss_tmr_ticks) != c.ticks) {
                if (errors < 12)
                    printf("  %s: timer command qpn %d cmd %d ticks %d, expected qpn %d cmd %d ticks %d\n",
                           cfg.name.c_str(), top->loss_tmr_qpn, top->loss_tmr_cmd, top->loss_tmr_ticks,
                           c.qpn, c.cmd, c.ticks);
                errors++;
            }
            expect_cmds.pop_front();
        }
    }
}

void Bench::step() {
    drive();
    top->clk = 0;
    top->eval();
    sample();
    top->clk = 1;
    top->eval();
    context->timeInc(1);
    cycle++;
    now++;
    tick_phase = tick_phase + 1 == tick_len ? 0 : tick_phase + 1;
}

int Bench::run() {
    for (int i = 0; i < cfg.qps; i++)
        qpns.push_back(int((uint64_t(i) * 1024) / cfg.qps + rnd(1024 / cfg.qps)));
    est.assign(qpns.size(), Estimate());
    busy_until.assign(qpns.size(), 0);
    top->host_cfg_rto_min = cfg.rto_min;
    top->host_cfg_rto_max = cfg.rto_max;
    top->host_cfg_rto_init = cfg.rto_init;
    tick_len = cfg.tick;
    now = chance(0.5) ? 0xFFFFFFFFu - 20000 : uint32_t(rng());

    std::vector<int> reset_at;
    for (int i = 0; i < cfg.resets; i++) reset_at.push_back(20000 + rnd(cfg.cycles - 40000));

    top->rst_n = 0;
    top->ctx_init_done = 0;
    for (int i = 0; i < 3; i++) step();
    top->rst_n = 1;
    uint64_t init_end = cycle + 300;
    tick_phase = 1 % tick_len;
    samples_from = cycle + 3 * tick_len + 40;

    for (int c = 0; c < cfg.cycles; c++) {
        if (cycle == init_end) {
            init_done = true;
            top->ctx_init_done = 1;
            first_cycle = cycle;
        }
        if (cfg.tick_change && c == cfg.cycles / 2) {
            // The next pulse comes one new tick length after the last one.
            tick_len = cfg.tick_change;
            tick_phase = tick_phase % tick_len;
            samples_from = cycle + 2 * tick_len + 40;
        }
        for (int r : reset_at) {
            if (c != r) continue;
            top->rst_n = 0;
            top->ctx_init_done = 0;
            init_done = false;
            for (int i = 0; i < 3; i++) step();
            top->rst_n = 1;
            reset_model();
            tick_phase = 1 % tick_len;
            samples_from = cycle + 3 * tick_len + 40;
            init_end = cycle + 100 + rnd(200);
        }
        step();
    }

    // Drain with everything ready
    cfg.push_rate = cfg.frame_rate = cfg.qp_reset_rate = 0;
    cfg.txb_ready = 1;
    if (cfg.park_share > 0) cfg.free_rate = 0.05;
    for (int i = 0; i < 20000 && !(queued.empty() && expect_frames.empty() && pipe.empty()); i++) step();
    for (int i = 0; i < 40; i++) step();
    if (!expect_frames.empty()) fail("frames never sent", expect_frames.size());
    if (!expect_cmds.empty()) fail("timer commands never sent", expect_cmds.size());
    if (!queued.empty()) fail("ACK requests never built", queued.size());
    if (frames < 50 || commands < 50 || samples < 20) fail("too little traffic", frames, samples);
    if (cfg.ctx_share > 0 && ctx_pushes < 50) fail("too few requests from the context", ctx_pushes);
    if (cfg.park_share > 0 && parks < 50) fail("too few parked requests", parks);

    printf("%-16s %s (%d checks, %d frames, %d commands, %d samples, %d mismatches)\n",
           cfg.name.c_str(), errors ? "FAIL" : "pass", checks, frames, commands, samples, errors);
    return errors;
}

int main(int argc, char** argv) {
    context.reset(new VerilatedContext);
    context->commandArgs(argc, argv);
    std::vector<Case> cases = {
        // name          seed cycles qps tick chg  min  max  init push frame grant txb  rst qprst
        {"random",          1, 100000, 64, 384,   0, 50, 50000, 1000, 0.05, 0.20, 0.5, 0.7, 0, 0.002},
        {"same_qp",         2, 100000,  3, 100,   0,  1, 60000,  700, 0.10, 0.45, 0.6, 0.8, 0, 0.0},
        {"many_qps",        3, 100000, 1024, 64,  0,  4, 9000,   300, 0.30, 0.20, 0.7, 0.9, 0, 0.001},
        {"busy_txb",        4, 100000, 128, 384,  0, 50, 50000, 1000, 0.20, 0.15, 0.9, 0.05, 0, 0.0},
        {"tick_change",     5, 120000, 32, 200, 37, 10, 20000,  500, 0.05, 0.25, 0.5, 0.7, 0, 0.002},
        {"tight_clamp",     6, 100000, 16, 50,    0, 300, 900,  123, 0.05, 0.25, 0.5, 0.7, 0, 0.0},
        {"reset_mid_run",   7, 150000, 64, 128,   0, 20, 40000,  800, 0.08, 0.20, 0.5, 0.6, 3, 0.002},
        {"tick_one",        8, 60000,  16, 1,     0,  5, 65535, 1000, 0.05, 0.20, 0.5, 0.7, 0, 0.0},
        {"reads_only",      9, 100000, 16, 128,   0, 10, 20000,  500, 0.05, 0.30, 0.5, 0.7, 0, 0.002, true},
        {"error_naks",     10, 100000, 64, 384,   0, 50, 50000, 1000, 0.10, 0.20, 0.5, 0.7, 0, 0.002, false, 0.3},
        // Job-full NAKs parked until READ jobs come back, scarce at first and then plenty
        {"parked_naks",    11, 100000, 256, 384,  0, 50, 50000, 1000, 0.10, 0.20, 0.5, 0.7, 1, 0.002, false, 0.1, 0.6, 0.01, 0.005},
        // Few jobs freed and many reservations handed back, as when ahead READ requests reserve
        {"returned_jobs",  12, 100000, 256, 384,  0, 50, 50000, 1000, 0.10, 0.20, 0.5, 0.7, 0, 0.002, false, 0.1, 0.6, 0.002, 0.05},
    };
    int passed = 0, failed = 0;
    for (const Case& c : cases) {
        if (getenv("CASE") && c.name != getenv("CASE")) continue;
        context.reset(new VerilatedContext);
        context->commandArgs(argc, argv);
        context->fatalOnError(false);
        int errs;
        {
            Bench bench(c);
            errs = bench.run();
        }
        if (context->gotError()) {
            printf("  assertion failed in %s\n", c.name.c_str());
            context->gotError(false);
            errs++;
        }
        (errs ? failed : passed)++;
    }
    printf("%d passed, %d failed\n", passed, failed);
    return failed ? 1 : 0;
}
