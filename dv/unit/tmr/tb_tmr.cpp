// Unit testbench for vdl_tmr: random timer commands on many QPs against a model of deadlines
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <deque>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "Vvdl_tmr.h"
#include "verilated.h"
#include "vdl_consts.h"

static std::unique_ptr<VerilatedContext> context;

struct Case {
    std::string name;
    uint64_t seed;
    int cycles;
    int tick;            // cycles per tick, 0 acts as 1
    int tick_change;     // second tick length from the middle of the run, 0 for none
    int qps;             // QPs in use, spread over the QPN space
    int rto_low, rto_high;
    int rto_max;
    int rnr_high;        // longest RNR delay in ticks
    int retry_limit;
    int resets;
    double load;         // chance of a command per cycle
    double error_rate;   // chance that a command is an error or a QP reset
    int late_ticks;      // an expiry may come this many ticks after its deadline
    int burst;           // QPs armed together at the start, 0 for none
};

struct Timer {
    bool running = false;
    uint32_t deadline = 0;
    bool rnr = false;
    uint64_t armed_at = 0;   // cycle of the command that started it
    uint64_t min_wait = 0;   // whole ticks in cycles, 0 when the tick length changed since
};

struct Qp {
    bool rts = false;
    bool outstanding = false;
    bool known = false;
    uint32_t rto = 0;
    uint32_t backoff = 0;
    uint32_t retry = 0;
    Timer rto_timer, ack_timer;
    bool op_open = false;
    uint64_t stopped_at = 0;  // an error stopped the timers here, a queued expiry may follow
    uint64_t quiet_at = 0;  // no command before this cycle
};

struct Response {
    uint64_t at;
    int qpn;
    int op;
};

static const uint32_t NOW_MASK = (1u << 18) - 1;
static int trace_qpn = -1;

class Bench {
  public:
    explicit Bench(const Case& c) : cfg(c), rng(c.seed), top(new Vvdl_tmr(context.get())) {}
    ~Bench() { top->final(); }
    int run();

  private:
    Case cfg;
    std::mt19937_64 rng;
    std::unique_ptr<Vvdl_tmr> top;
    std::vector<Qp> qp;
    std::vector<int> qpns;
    uint64_t cycle = 0;
    uint32_t now_tick = 0;      // ticks seen by the model, as the unit counts them
    int tick_len = 1;
    uint64_t last_tick_cycle = 0;
    bool tick_seen = false;
    int skip_period_checks = 0;
    bool init_done = false;
    std::deque<Response> responses;
    std::deque<int> expect_ackq, expect_evt;
    int errors = 0, checks = 0, expiries = 0, rearms = 0;

    uint32_t rnd(uint32_t n) { return n ? uint32_t(rng() % n) : 0; }
    bool chance(double p) { return std::uniform_real_distribution<double>(0, 1)(rng) < p; }
    void fail(const char* what, int qpn, uint32_t a = 0, uint32_t b = 0) {
        if (errors < 12)
            printf("  %s: %s qpn %d (%u, %u) at cycle %llu tick %u\n", cfg.name.c_str(), what, qpn,
                   a, b, (unsigned long long)cycle, now_tick);
        errors++;
    }

    uint32_t rto_ticks(const Qp& q, uint32_t backoff) const {
        uint64_t rto = q.known ? q.rto : uint64_t(RTO_INIT);
        uint64_t t = rto << backoff;
        if (t > uint64_t(cfg.rto_max)) t = cfg.rto_max;
        return uint32_t(t);
    }
    void start(Timer& t, uint32_t ticks, bool rnr) {
        t.running = true;
        t.deadline = (now_tick + ticks + 1) & NOW_MASK;
        t.rnr = rnr;
        t.armed_at = cycle;
        t.min_wait = uint64_t(ticks) * uint64_t(tick_len);
    }
    bool quiet(int n) const {
        const Qp& q = qp[n];
        if (q.op_open || cycle < q.quiet_at) return false;
        for (const Timer* t : {&q.rto_timer, &q.ack_timer})
            if (t->running && int32_t(t->deadline - now_tick) <= 1) return false;
        return true;
    }

    void clear_inputs();
    void reset_model();
    void command();
    void sample();
    void step();
    static const uint32_t RTO_INIT = 97;
    // The wheel walks a slot in a few cycles, so timers are only checked with longer ticks.
    static const int MIN_TIMED_TICK = 8;
};

void Bench::clear_inputs() {
    top->sq_tmr_arm_valid = 0;
    top->loss_tmr_valid = 0;
    top->rxo_tmr_arm_valid = 0;
    top->ctx_upd_valid = 0;
    top->ctx_upd_to_error = 0;
    top->host_qp_wr_valid = 0;
    top->ctx_tmr_rsp_valid = 0;
    top->ctx_tmr_req_ready = 0;
}

void Bench::reset_model() {
    for (Qp& q : qp) q = Qp();
    responses.clear();
    expect_ackq.clear();
    expect_evt.clear();
}

// One random command on a quiet QP, applied to the model at once
void Bench::command() {
    int n = rnd(qpns.size());
    if (!quiet(n)) return;
    Qp& q = qp[n];
    int qpn = qpns[n];
    q.quiet_at = cycle + 24;

    // Errors and QP resets
    if (chance(cfg.error_rate)) {
        if (q.rts && chance(0.5)) {
            top->ctx_upd_valid = 1;
            top->ctx_upd_qpn = qpn;
            top->ctx_upd_state = VDL_QPS_ERROR;
            top->ctx_upd_una = 0;
            top->ctx_upd_next_psn = 5;
            top->ctx_upd_to_error = 1;
            q.rts = false;
            q.outstanding = false;
            q.rto_timer.running = false;
            q.ack_timer.running = false;
            q.stopped_at = cycle;
        } else {
            top->host_qp_wr_valid = 1;
            top->host_qp_wr_qpn = qpn;
            top->host_qp_wr_mask = 1u << VDL_MQ_STATE;
            for (int w = 0; w < 32; w++) top->host_qp_wr_arg[w] = rng();
            top->host_qp_wr_arg[VDL_MQ_ARG_STATE] = VDL_QPS_RESET;
            Qp fresh;
            fresh.quiet_at = q.quiet_at;
            fresh.stopped_at = cycle;
            q = fresh;
        }
        return;
    }

    // Requester state
    if (!q.rts || chance(0.12)) {
        bool rts = q.rts || chance(0.9);
        bool outstanding = rts && chance(0.75);
        top->ctx_upd_valid = 1;
        top->ctx_upd_qpn = qpn;
        top->ctx_upd_state = rts ? VDL_QPS_RTS : VDL_QPS_INIT;
        top->ctx_upd_una = 100;
        top->ctx_upd_next_psn = outstanding ? 100 + 1 + rnd(100) : 100;
        top->ctx_upd_to_error = 0;
        q.rts = rts;
        q.outstanding = outstanding;
        // An arm may come with the update that makes data outstanding, as it does from vdl_sq.
        if (outstanding && chance(0.5)) {
            top->sq_tmr_arm_valid = 1;
            top->sq_tmr_arm_qpn = qpn;
            if (!q.rto_timer.running) start(q.rto_timer, rto_ticks(q, q.backoff), false);
        }
        return;
    }

    int kind = rnd(10);
    if (kind < 3) {
        top->sq_tmr_arm_valid = 1;
        top->sq_tmr_arm_qpn = qpn;
        if (!q.rto_timer.running && q.outstanding) start(q.rto_timer, rto_ticks(q, q.backoff), false);
    } else if (kind < 8) {
        int cmd = kind == 7 ? (chance(0.3) ? VDL_TMR_RNR : VDL_TMR_SET_RTO)
                            : (q.outstanding ? VDL_TMR_RESTART : VDL_TMR_CANCEL);
        uint32_t ticks = cmd == VDL_TMR_RNR ? rnd(cfg.rnr_high + 1)
                                            : cfg.rto_low + rnd(cfg.rto_high - cfg.rto_low + 1);
        top->loss_tmr_valid = 1;
        top->loss_tmr_qpn = qpn;
        top->loss_tmr_cmd = cmd;
        top->loss_tmr_ticks = ticks;
        if (cmd == VDL_TMR_RNR) {
            start(q.rto_timer, ticks, true);
        } else {
            q.known = true;
            q.rto = ticks;
            if (cmd != VDL_TMR_SET_RTO) q.backoff = 0;
            if (cmd == VDL_TMR_RESTART && q.outstanding &&
                !(q.rto_timer.running && q.rto_timer.rnr))
                start(q.rto_timer, ticks, false);
            if (cmd == VDL_TMR_CANCEL && !q.outstanding) q.rto_timer.running = false;
        }
    } else {
        uint32_t ticks = rnd(3) == 0 ? rnd(3) : 1 + rnd(cfg.rto_high);
        top->rxo_tmr_arm_valid = 1;
        top->rxo_tmr_arm_qpn = qpn;
        top->rxo_tmr_arm_ticks = ticks;
        start(q.ack_timer, ticks, false);
    }
}

// Outputs of this cycle, before the clock edge
void Bench::sample() {
    // Time base
    if (top->tmr_tick) {
        if (tick_seen && skip_period_checks == 0) {
            checks++;
            if (int(cycle - last_tick_cycle) != tick_len)
                fail("tick period", -1, uint32_t(cycle - last_tick_cycle), tick_len);
        }
        if (skip_period_checks) skip_period_checks--;
        tick_seen = true;
        last_tick_cycle = cycle;
    }

    // ACK requests and counter events
    if (top->tmr_loss_ackq_valid) {
        checks++;
        if (expect_ackq.empty() || expect_ackq.front() != int(top->tmr_loss_ackq_qpn))
            fail("unexpected ACK request", top->tmr_loss_ackq_qpn);
        if (!expect_ackq.empty()) expect_ackq.pop_front();
    }
    if (top->tmr_obs_evt_valid) {
        checks++;
        if (top->tmr_obs_evt_id != VDL_EVT_TIMEOUT || top->tmr_obs_evt_bytes != 0)
            fail("event id", top->tmr_obs_evt_qpn, top->tmr_obs_evt_id);
        if (expect_evt.empty() || expect_evt.front() != int(top->tmr_obs_evt_qpn))
            fail("unexpected timeout event", top->tmr_obs_evt_qpn);
        if (!expect_evt.empty()) expect_evt.pop_front();
    }

    // Timer ops taken by the stand-in context
    top->ctx_tmr_req_ready = init_done && chance(0.8);
    top->eval();
    if (top->tmr_ctx_req_valid && top->ctx_tmr_req_ready) {
        int qpn = top->tmr_ctx_req_qpn;
        int op = top->tmr_ctx_req_op;
        int n = -1;
        for (size_t i = 0; i < qpns.size(); i++)
            if (qpns[i] == qpn) n = int(i);
        checks++;
        expiries++;
        if (n < 0) {
            fail("expiry of an unused QP", qpn);
        } else {
            Qp& q = qp[n];
            Timer& t = op == VDL_OP_TMR_ACK ? q.ack_timer : q.rto_timer;
            int32_t late = int32_t((now_tick - t.deadline) << 14) >> 14;
            if (!t.running && cycle < q.stopped_at + 32) {
                // Queued before the error stopped the timer; the context ignores it.
            } else if (!t.running) fail("expiry of a stopped timer", qpn, op);
            else if (late < 0) fail("early expiry", qpn, t.deadline, now_tick);
            else if (cycle - t.armed_at < t.min_wait)
                fail("expiry before its whole ticks", qpn, uint32_t(cycle - t.armed_at), uint32_t(t.min_wait));
            else if (late > cfg.late_ticks) fail("late expiry", qpn, t.deadline, now_tick);
            else if (op != (op == VDL_OP_TMR_ACK ? VDL_OP_TMR_ACK
                                                 : t.rnr ? VDL_OP_TMR_RNR : VDL_OP_TMR_RTO))
                fail("expiry op", qpn, op);
            if (qpn == trace_qpn) printf("    %llu t%u expiry op %d deadline %u\n", (unsigned long long)cycle, now_tick, op, t.deadline);
            t.running = false;
            q.op_open = true;
            responses.push_back({cycle + 5 + rnd(3), qpn, op});
        }
    }
}

// Inputs of the next cycle, then the clock edge
void Bench::step() {
    sample();
    if (top->tmr_tick) now_tick = (now_tick + 1) & NOW_MASK;
    top->clk = 1;
    top->eval();
    context->timeInc(1);
    cycle++;

    top->clk = 0;
    clear_inputs();
    top->ctx_tmr_req_ready = 0;

    // Results of the stand-in context, in order and at most one per cycle
    if (!responses.empty() && responses.front().at <= cycle) {
        Response r = responses.front();
        responses.pop_front();
        int n = 0;
        while (qpns[n] != r.qpn) n++;
        Qp& q = qp[n];
        q.op_open = false;
        q.quiet_at = cycle + 24;
        top->ctx_tmr_rsp_valid = 1;
        top->ctx_tmr_rsp_qpn = r.qpn;
        top->ctx_tmr_rsp_op = r.op;
        top->ctx_tmr_rsp_ok = 0;
        top->ctx_tmr_rsp_tag = 0;
        for (int w = 0; w < 8; w++) top->ctx_tmr_rsp_res[w] = 0;
        uint32_t res = 0;
        bool fired = q.rts && q.outstanding;
        if (r.op == VDL_OP_TMR_RTO) {
            bool to_error = fired && q.retry + 1 > uint32_t(cfg.retry_limit);
            uint32_t backoff = fired && !to_error ? std::min(q.backoff + 1, 15u) : q.backoff;
            res = (fired << VDL_R_TMR_FIRED) | (to_error << VDL_R_TMR_TO_ERROR) |
                  (q.outstanding << VDL_R_TMR_OUTSTANDING) | (backoff << VDL_R_TMR_BACKOFF_LSB);
            if (fired) expect_evt.push_back(r.qpn);
            if (to_error) {
                top->ctx_upd_valid = 1;
                top->ctx_upd_qpn = r.qpn;
                top->ctx_upd_state = VDL_QPS_ERROR;
                top->ctx_upd_una = 0;
                top->ctx_upd_next_psn = 9;
                top->ctx_upd_to_error = 1;
                q.rts = false;
                q.outstanding = false;
                q.rto_timer.running = false;
                q.ack_timer.running = false;
                q.stopped_at = cycle;
            } else if (fired) {
                q.retry++;
                q.backoff = backoff;
                start(q.rto_timer, rto_ticks(q, backoff), false);
                rearms++;
            }
        } else if (r.op == VDL_OP_TMR_RNR) {
            res = (fired << VDL_R_TMR_FIRED) | (q.outstanding << VDL_R_TMR_OUTSTANDING) |
                  (q.backoff << VDL_R_TMR_BACKOFF_LSB);
            if (fired) start(q.rto_timer, rto_ticks(q, q.backoff), false);
        } else {
            bool queue = chance(0.7);
            res = (queue << VDL_R_TMR_FIRED) | (queue << VDL_R_TMR_ACK_QUEUE);
            if (queue) expect_ackq.push_back(r.qpn);
        }
        top->ctx_tmr_rsp_res[0] = res;
    } else if (init_done && tick_len >= MIN_TIMED_TICK && chance(cfg.load)) {
        command();
    }

    if (trace_qpn >= 0) {
        if (top->sq_tmr_arm_valid && top->sq_tmr_arm_qpn == trace_qpn) printf("    %llu t%u sq arm\n", (unsigned long long)cycle, now_tick);
        if (top->loss_tmr_valid && top->loss_tmr_qpn == trace_qpn) printf("    %llu t%u loss cmd %d ticks %d\n", (unsigned long long)cycle, now_tick, top->loss_tmr_cmd, top->loss_tmr_ticks);
        if (top->rxo_tmr_arm_valid && top->rxo_tmr_arm_qpn == trace_qpn) printf("    %llu t%u rxo arm %d\n", (unsigned long long)cycle, now_tick, top->rxo_tmr_arm_ticks);
        if (top->ctx_upd_valid && top->ctx_upd_qpn == trace_qpn) printf("    %llu t%u upd state %d out %d err %d\n", (unsigned long long)cycle, now_tick, top->ctx_upd_state, top->ctx_upd_una != top->ctx_upd_next_psn, top->ctx_upd_to_error);
        if (top->host_qp_wr_valid && top->host_qp_wr_qpn == trace_qpn) printf("    %llu t%u qp reset\n", (unsigned long long)cycle, now_tick);
        if (top->ctx_tmr_rsp_valid && top->ctx_tmr_rsp_qpn == trace_qpn) printf("    %llu t%u result op %d res %x\n", (unsigned long long)cycle, now_tick, top->ctx_tmr_rsp_op, top->ctx_tmr_rsp_res[0]);
    }

    // Missed expiries
    for (size_t i = 0; i < qp.size(); i++) {
        const Qp& q = qp[i];
        for (const Timer* t : {&q.rto_timer, &q.ack_timer}) {
            if (!t->running) continue;
            int32_t late = int32_t((now_tick - t->deadline) << 14) >> 14;
            if (late > cfg.late_ticks + 1) {
                fail("missed expiry", qpns[i], t->deadline, now_tick);
                qp[i].rto_timer.running = qp[i].ack_timer.running = false;
            }
        }
    }
    top->eval();
}

int Bench::run() {
    for (int i = 0; i < cfg.qps; i++) qpns.push_back(int((uint64_t(i) * 1024) / cfg.qps + rnd(1024 / cfg.qps)));
    qp.assign(qpns.size(), Qp());

    auto set_tick = [&](int len) {
        top->host_cfg_tick = len;
        tick_len = len ? len : 1;
        skip_period_checks = 2;
        for (Qp& q : qp) q.rto_timer.min_wait = q.ack_timer.min_wait = 0;
    };
    top->host_cfg_rto_min = 1;
    top->host_cfg_rto_max = cfg.rto_max;
    top->host_cfg_rto_init = RTO_INIT;
    set_tick(cfg.tick);

    std::vector<int> reset_at;
    for (int i = 0; i < cfg.resets; i++) reset_at.push_back(5000 + rnd(cfg.cycles - 10000));

    // Reset, the init sweep, then traffic
    top->clk = 0;
    clear_inputs();
    top->ctx_init_done = 0;
    top->rst_n = 0;
    top->eval();
    for (int i = 0; i < 3; i++) step();
    top->rst_n = 1;
    uint64_t init_end = cycle + 200;
    now_tick = 0;
    tick_seen = false;

    for (int c = 0; c < cfg.cycles; c++) {
        if (cycle == init_end) {
            init_done = true;
            top->ctx_init_done = 1;
            // A command in the first cycle after the sweep. With very short ticks it is an arm
            // that must start nothing, because no data is outstanding.
            if (tick_len >= MIN_TIMED_TICK) {
                top->rxo_tmr_arm_valid = 1;
                top->rxo_tmr_arm_qpn = qpns[0];
                top->rxo_tmr_arm_ticks = 3;
                start(qp[0].ack_timer, 3, false);
            } else {
                top->sq_tmr_arm_valid = 1;
                top->sq_tmr_arm_qpn = qpns[0];
            }
            qp[0].quiet_at = cycle + 24;
            top->eval();

            // Many QPs armed in one cycle each, all due in the same tick
            double load = cfg.load;
            if (cfg.burst) cfg.load = 0;
            for (int b = 0; b < cfg.burst && b + 1 < int(qpns.size()); b++) {
                step();
                Qp& q = qp[b + 1];
                top->ctx_upd_valid = 1;
                top->ctx_upd_qpn = qpns[b + 1];
                top->ctx_upd_state = VDL_QPS_RTS;
                top->ctx_upd_una = 0;
                top->ctx_upd_next_psn = 1;
                top->ctx_upd_to_error = 0;
                top->sq_tmr_arm_valid = 1;
                top->sq_tmr_arm_qpn = qpns[b + 1];
                q.rts = q.outstanding = true;
                q.quiet_at = ~0ull;
                if (!q.rto_timer.running) start(q.rto_timer, RTO_INIT, false);
                top->eval();
            }
            cfg.load = load;
        }
        if (cfg.tick_change && c == cfg.cycles / 2) set_tick(cfg.tick_change);
        for (int r : reset_at) {
            if (c != r) continue;
            top->rst_n = 0;
            top->ctx_init_done = 0;
            init_done = false;
            clear_inputs();
            top->eval();
            for (int i = 0; i < 3; i++) step();
            top->rst_n = 1;
            reset_model();
            now_tick = 0;
            tick_seen = false;
            skip_period_checks = 1;
            init_end = cycle + 100 + rnd(200);
        }
        step();
        if (cfg.burst && c == cfg.cycles / 4)
            for (Qp& q : qp) q.quiet_at = std::min<uint64_t>(q.quiet_at, cycle);
    }

    // Drain: stop issuing, let every pending op answer
    for (int i = 0; i < 200; i++) {
        double load = cfg.load;
        cfg.load = 0;
        step();
        cfg.load = load;
    }
    if (!expect_ackq.empty()) fail("ACK request never came", expect_ackq.front());
    if (!expect_evt.empty()) fail("timeout event never came", expect_evt.front());
    if (expiries < 20) fail("too few expiries to mean anything", -1, expiries);

    printf("%-18s %s (%d checks, %d expiries, %d re-arms, %d mismatches)\n", cfg.name.c_str(),
           errors ? "FAIL" : "pass", checks, expiries, rearms, errors);
    return errors;
}

int main(int argc, char** argv) {
    if (getenv("TRACE_QPN")) trace_qpn = atoi(getenv("TRACE_QPN"));
    context.reset(new VerilatedContext);
    context->commandArgs(argc, argv);
    std::vector<Case> cases = {
        // The first case runs one-cycle ticks long enough for the tick count to wrap, then
        // timers on either side of the wrap.
        // name            seed  cycles tick chg  qps rto       max  rnr  lim rst load err  late burst
        {"tick_lengths",     1, 522000,  0,  24,  16, 2, 40,    90,  20, 7, 0, 0.05, 0.0, 1, 0},
        {"random_small",     2, 300000, 48,   0,  64, 2, 200,  400,  60, 7, 0, 0.10, 0.01, 1, 0},
        {"random_wide",      3, 400000, 64,   0, 256, 1, 300, 2000, 3000, 7, 0, 0.20, 0.01, 1, 0},
        {"backoff_cap",      4, 300000, 32,   0,  32, 5, 25,    70,  10, 7, 0, 0.03, 0.0, 1, 0},
        {"tick_change",      5, 300000, 40,  23,  64, 1, 150,  600, 300, 7, 0, 0.10, 0.01, 1, 0},
        {"errors",           6, 200000, 32,   0,  64, 2, 100,  300,  50, 3, 0, 0.10, 0.10, 1, 0},
        {"reset_mid_run",    7, 300000, 48,   0, 128, 1, 200,  500, 400, 7, 3, 0.15, 0.01, 1, 0},
        {"burst",            8, 200000, 384,  0, 512, 2, 100,  300,  50, 7, 0, 0.05, 0.0, 4, 500},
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
