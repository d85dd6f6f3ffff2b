// Unit testbench for vdl_ctx: random ops from every client against a sequential model
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <deque>
#include <initializer_list>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "Vvdl_ctx.h"
#include "verilated.h"
#include "vdl_consts.h"

typedef unsigned __int128 u128;

static const uint32_t PSN_MASK = 0xFFFFFF;
static const int ENTRY_WORDS = (VDL_CX_W + 31) / 32;
static const int ARG_WORDS = VDL_CTX_ARG_W / 32;
static const int RES_WORDS = VDL_CTX_RES_W / 32;
static const int SNAP_WORDS = (VDL_SNAP_W + 31) / 32;

// Bit vectors
struct Bits {
    std::vector<uint32_t> w;
    explicit Bits(int words = 0) : w(words, 0) {}
    uint64_t get(int lsb, int width) const {
        uint64_t v = 0;
        for (int i = 0; i < width; i++) {
            int b = lsb + i;
            if ((w[b / 32] >> (b % 32)) & 1) v |= uint64_t(1) << i;
        }
        return v;
    }
    void set(int lsb, int width, uint64_t v) {
        for (int i = 0; i < width; i++) {
            int b = lsb + i;
            uint32_t bit = uint32_t(1) << (b % 32);
            if ((v >> i) & 1)
                w[b / 32] |= bit;
            else
                w[b / 32] &= ~bit;
        }
    }
    u128 get128(int lsb) const {
        return (u128(get(lsb + 64, 64)) << 64) | get(lsb, 64);
    }
    void set128(int lsb, u128 v) {
        set(lsb, 64, uint64_t(v));
        set(lsb + 64, 64, uint64_t(v >> 64));
    }
    bool operator==(const Bits& o) const { return w == o.w; }
};

static bool bit_of(u128 v, int i) { return i >= 0 && i < 128 && ((v >> i) & 1); }
static u128 one_at(int i) { return (i >= 0 && i < 128) ? (u128(1) << i) : 0; }
static int popcount128(u128 v) {
    return __builtin_popcountll(uint64_t(v)) + __builtin_popcountll(uint64_t(v >> 64));
}
static uint32_t psn_add(uint32_t a, int64_t b) { return uint32_t((int64_t(a) + b) & PSN_MASK); }
static uint32_t psn_sub(uint32_t a, uint32_t b) { return (a - b) & PSN_MASK; }

// Context entry of the model
struct Entry {
    uint32_t state = 0, err_cause = 0, drained = 0, cls = 0, pd = 0, send_cq = 0, recv_cq = 0;
    uint32_t mtu = 0, loss_mode = 0, dupack_thr = 0, retry_limit = 0, rnr_limit = 0;
    uint32_t ack_count = 0, ack_time = 0, pool_cap = 0, rnr_delay = 0;
    uint32_t next_psn = 0, una = 0, send_msn = 0, sr_msn = 0, retry_cnt = 0, rnr_cnt = 0;
    uint32_t backoff = 0, dupack_cnt = 0, in_recovery = 0, recovery_psn = 0, round_ts = 0;
    u128 sack = 0, retx = 0, rdresp = 0;
    uint32_t epsn = 0, rx_msn = 0, pkt_since_ack = 0, echo_ts = 0, ack_pending = 0;
    uint32_t nak_pending = 0, nak_syn = 0, nak_psn = 0, block_valid = 0, block_even = 0;
    uint32_t block_odd = 0, cum_offset = 0;

    Bits pack() const {
        Bits b(ENTRY_WORDS);
        b.set(VDL_CX_STATE_LSB, VDL_CX_STATE_W, state);
        b.set(VDL_CX_ERR_CAUSE_LSB, VDL_CX_ERR_CAUSE_W, err_cause);
        b.set(VDL_CX_DRAINED_LSB, 1, drained);
        b.set(VDL_CX_CLASS_LSB, VDL_CX_CLASS_W, cls);
        b.set(VDL_CX_PD_LSB, VDL_CX_PD_W, pd);
        b.set(VDL_CX_SEND_CQ_LSB, VDL_CX_CQ_W, send_cq);
        b.set(VDL_CX_RECV_CQ_LSB, VDL_CX_CQ_W, recv_cq);
        b.set(VDL_CX_MTU_LSB, VDL_CX_MTU_W, mtu);
        b.set(VDL_CX_LOSS_MODE_LSB, VDL_CX_LOSS_MODE_W, loss_mode);
        b.set(VDL_CX_DUPACK_THR_LSB, VDL_CX_DUPACK_THR_W, dupack_thr);
        b.set(VDL_CX_RETRY_LIMIT_LSB, VDL_CX_RETRY_LIMIT_W, retry_limit);
        b.set(VDL_CX_RNR_LIMIT_LSB, VDL_CX_RNR_LIMIT_W, rnr_limit);
        b.set(VDL_CX_ACK_COUNT_LSB, VDL_CX_ACK_COUNT_W, ack_count);
        b.set(VDL_CX_ACK_TIME_LSB, VDL_CX_ACK_TIME_W, ack_time);
        b.set(VDL_CX_POOL_CAP_LSB, VDL_CX_POOL_CAP_W, pool_cap);
        b.set(VDL_CX_RNR_DELAY_LSB, VDL_CX_RNR_DELAY_W, rnr_delay);
        b.set(VDL_CX_NEXT_PSN_LSB, VDL_PSN_W, next_psn);
        b.set(VDL_CX_UNA_LSB, VDL_PSN_W, una);
        b.set(VDL_CX_SEND_MSN_LSB, VDL_MSN_W, send_msn);
        b.set(VDL_CX_SR_MSN_LSB, VDL_MSN_W, sr_msn);
        b.set(VDL_CX_RETRY_CNT_LSB, VDL_CX_RETRY_CNT_W, retry_cnt);
        b.set(VDL_CX_RNR_CNT_LSB, VDL_CX_RNR_CNT_W, rnr_cnt);
        b.set(VDL_CX_BACKOFF_LSB, VDL_CX_BACKOFF_W, backoff);
        b.set(VDL_CX_DUPACK_CNT_LSB, VDL_CX_DUPACK_CNT_W, dupack_cnt);
        b.set(VDL_CX_IN_RECOVERY_LSB, 1, in_recovery);
        b.set(VDL_CX_RECOVERY_PSN_LSB, VDL_PSN_W, recovery_psn);
        b.set(VDL_CX_ROUND_TS_LSB, VDL_TS_W, round_ts);
        b.set128(VDL_CX_SACK_LSB, sack);
        b.set128(VDL_CX_RETX_LSB, retx);
        b.set128(VDL_CX_RDRESP_LSB, rdresp);
        b.set(VDL_CX_EPSN_LSB, VDL_PSN_W, epsn);
        b.set(VDL_CX_RX_MSN_LSB, VDL_MSN_W, rx_msn);
        b.set(VDL_CX_PKT_SINCE_ACK_LSB, VDL_CX_PKT_SINCE_ACK_W, pkt_since_ack);
        b.set(VDL_CX_ECHO_TS_LSB, VDL_TS_W, echo_ts);
        b.set(VDL_CX_ACK_PENDING_LSB, 1, ack_pending);
        b.set(VDL_CX_NAK_PENDING_LSB, 1, nak_pending);
        b.set(VDL_CX_NAK_SYN_LSB, VDL_SYN_W, nak_syn);
        b.set(VDL_CX_NAK_PSN_LSB, VDL_PSN_W, nak_psn);
        b.set(VDL_CX_BLOCK_VALID_LSB, 2, block_valid);
        b.set(VDL_CX_BLOCK_EVEN_LSB, VDL_POOL_BLOCK_W, block_even);
        b.set(VDL_CX_BLOCK_ODD_LSB, VDL_POOL_BLOCK_W, block_odd);
        b.set(VDL_CX_CUM_OFFSET_LSB, VDL_CX_CUM_OFFSET_W, cum_offset);
        return b;
    }
};

// Ops as seen at the ports
struct Op {
    int client = 0;  // 0 rx, 1 ack, 2 tmr, 3 tx, 4 host, 5 snapshot, 6..8 error ports
    uint32_t qpn = 0, op = 0, tag = 0;
    Bits arg{ARG_WORDS};
};

struct Rsp {
    uint32_t qpn = 0, op = 0, tag = 0, ok = 0;
    Bits res{RES_WORDS};
};

struct Upd {
    uint32_t qpn, state, cls, window_open, retx_pending, una, next_psn, epsn, to_error, cause;
};

struct Evt {
    uint32_t qpn, count;
};

// Sequential model of the unit, applied in grant order
struct Model {
    Entry entry[VDL_NUM_QP];
    u128 block[2][64 * 2];
    u128 ends[2][64 * 2];  // PSNs that end a SEND or WRITE with immediate
    bool free_block[2][128];
    int used[VDL_NUM_CLASS][2];
    int resv[VDL_NUM_CLASS];
    int limit[VDL_NUM_CLASS];
    int owner[2][128];
    int handovers = 0;  // blocks allocated by a QP other than their last holder
    bool error_nak = false;  // the last error op recorded a NAK
    bool queue_nak = false;  // and asked for an ACK slot
    bool stale_error = false;  // the last error op named a connection that is gone
    bool covered_error = false;  // the last error op was a resend failure UNA had passed
    int closed_round_acks = 0;  // bitmap ACKs older than the round time, taken with no round open
    int open_round_acks = 0;    // and held back by an open round

    // Frees become visible to allocations two cycles after the freeing op's modify 2
    struct PendingFree {
        uint64_t visible;
        int bank, index, cls;
    };
    std::deque<PendingFree> pending_free;

    // Grant timing, to place each op's modify 2 cycle
    bool have_prev = false;
    uint32_t prev_qpn = 0;
    uint64_t prev_read_data = 0;

    void reset() {
        for (auto& e : entry) e = Entry();
        for (int b = 0; b < 2; b++)
            for (int i = 0; i < 128; i++) {
                free_block[b][i] = true;
                block[b][i] = 0;
                ends[b][i] = 0;
            }
        memset(used, 0, sizeof(used));
        memset(owner, 0xff, sizeof(owner));
        pending_free.clear();
        have_prev = false;
    }

    uint64_t modify2_cycle(uint32_t qpn, uint64_t grant) {
        bool hold = have_prev && prev_qpn == qpn && prev_read_data == grant + 1;
        uint64_t read_data = grant + 2 + (hold ? 1 : 0);
        have_prev = true;
        prev_qpn = qpn;
        prev_read_data = read_data;
        return read_data + 2;
    }

    void apply_frees(uint64_t now) {
        while (!pending_free.empty() && pending_free.front().visible <= now) {
            auto& f = pending_free.front();
            free_block[f.bank][f.index] = true;
            used[f.cls][f.bank]--;
            pending_free.pop_front();
        }
    }

    int unused_resv(int bank) {
        int total = 0;
        for (int c = 0; c < VDL_NUM_CLASS; c++)
            if (used[c][bank] < resv[c]) total += resv[c] - used[c][bank];
        return total;
    }

    int lowest_free(int bank) {
        for (int i = 0; i < 128; i++)
            if (free_block[bank][i]) return i;
        return -1;
    }

    bool alloc_allowed(int cls, int bank) {
        int free_count = 0;
        for (int i = 0; i < 128; i++) free_count += free_block[bank][i];
        if (free_count == 0) return false;
        if (used[cls][bank] < resv[cls]) return true;
        return used[cls][bank] < limit[cls] && free_count > unused_resv(bank);
    }

    // Block held by a QP in a bank, zero if none
    u128 held_block(const Entry& e, int bank) {
        if (!((e.block_valid >> bank) & 1)) return 0;
        int index = (bank ? e.block_odd : e.block_even) >> 1;
        return block[bank][index];
    }

    bool marked(const Entry& e, uint32_t psn) {
        int bank = (psn >> 7) & 1;
        return bit_of(held_block(e, bank), psn & 127);
    }

    bool end_marked(const Entry& e, uint32_t psn) {
        int bank = (psn >> 7) & 1;
        if (!((e.block_valid >> bank) & 1)) return false;
        int index = (bank ? e.block_odd : e.block_even) >> 1;
        return bit_of(ends[bank][index], psn & 127);
    }

    void to_error(Entry& e, uint32_t cause) {
        if (e.state != VDL_QPS_ERROR) {
            e.err_cause = cause;
            e.drained = 0;
        }
        e.state = VDL_QPS_ERROR;
        e.block_valid = 0;
    }

    // Pool frees implied by the block valid bits
    void release_blocks(const Entry& before, const Entry& after, uint64_t modify2) {
        for (int bank = 0; bank < 2; bank++) {
            if (((before.block_valid >> bank) & 1) && !((after.block_valid >> bank) & 1)) {
                int index = (bank ? before.block_odd : before.block_even) >> 1;
                pending_free.push_back({modify2 + 2, bank, index, int(before.cls)});
            }
        }
    }

    // TX ops and timers
    void tx_op(Entry& e, const Op& op, uint32_t now, Rsp& r) {
        bool rts = e.state == VDL_QPS_RTS;
        uint32_t in_flight = psn_sub(e.next_psn, e.una);
        switch (op.op) {
            case VDL_OP_TX_NEW: {
                uint32_t count = op.arg.get(VDL_A_NEW_COUNT_LSB, VDL_A_NEW_COUNT_W);
                bool read = op.arg.get(VDL_A_NEW_READ, 1);
                bool sr = op.arg.get(VDL_A_NEW_SR, 1);
                bool start = op.arg.get(VDL_A_NEW_MSG_START, 1);
                uint32_t span = psn_sub(psn_add(e.next_psn, count), e.una + 1);
                r.ok = rts && span < 128;
                r.res.set(VDL_R_NEW_PSN_LSB, 24, e.next_psn);
                r.res.set(VDL_R_NEW_TS_LSB, 32, now);
                r.res.set(VDL_R_NEW_UNA_LSB, 24, e.una);
                r.res.set(VDL_R_NEW_MSN_LSB, 24, start ? e.send_msn : psn_add(e.send_msn, -1));
                r.res.set(VDL_R_NEW_SR_MSN_LSB, 24,
                          (sr && start) ? e.sr_msn : psn_add(e.sr_msn, -1));
                if (r.ok) {
                    if (read)
                        for (uint32_t i = 0; i < count; i++) e.rdresp |= one_at(in_flight + i);
                    e.next_psn = psn_add(e.next_psn, count);
                    e.send_msn = psn_add(e.send_msn, start);
                    e.sr_msn = psn_add(e.sr_msn, sr && start);
                }
                break;
            }
            case VDL_OP_TX_RETX: {
                r.ok = rts && e.retx != 0;
                r.res.set(VDL_R_RETX_TS_LSB, 32, now);
                if (r.ok) {
                    int i = 0;
                    while (!bit_of(e.retx, i)) i++;
                    e.retx &= ~one_at(i);
                    r.res.set(VDL_R_RETX_PSN_LSB, 24, psn_add(e.una, i));
                    r.res.set(VDL_R_RETX_MORE, 1, e.retx != 0);
                    r.res.set(VDL_R_RETX_READ, 1, bit_of(e.rdresp, i));
                    e.round_ts = now;
                    // In bitmap mode the recovery bit holds the open round
                    if (e.loss_mode == VDL_LOSS_BITMAP) e.in_recovery = 1;
                }
                break;
            }
            case VDL_OP_TX_VALIDATE: {
                uint32_t d = psn_sub(op.arg.get(VDL_A_VAL_PSN_LSB, 24), e.una);
                // The PSN at UNA and a READ PSN awaiting its response are outstanding even
                // when SACKed
                r.ok = rts && d < in_flight && (d == 0 || !bit_of(e.sack, d) || bit_of(e.rdresp, d));
                // The validated packet leaves now: the round is timed from it, and a new mark
                // of its PSN is served by it
                if (r.ok) {
                    e.retx &= ~one_at(int(d));
                    e.round_ts = now;
                    if (e.loss_mode == VDL_LOSS_BITMAP) e.in_recovery = 1;
                }
                break;
            }
            case VDL_OP_TX_RDRESP:
                r.ok = rts;
                break;
            case VDL_OP_TMR_RTO: {
                bool fired = rts && in_flight != 0;
                bool error = fired && e.retry_cnt + 1 > e.retry_limit;
                r.ok = fired;
                r.res.set(VDL_R_TMR_FIRED, 1, fired);
                r.res.set(VDL_R_TMR_TO_ERROR, 1, error);
                r.res.set(VDL_R_TMR_OUTSTANDING, 1, in_flight != 0);
                if (error) {
                    to_error(e, VDL_ST_RETRY_EXCEEDED);
                } else if (fired) {
                    e.retry_cnt++;
                    e.dupack_cnt = 0;
                    e.in_recovery = 0;
                    for (uint32_t i = 0; i < in_flight && i < 128; i++) {
                        bool acked = bit_of(e.sack, i) && !bit_of(e.rdresp, i);
                        if (e.loss_mode == VDL_LOSS_TIMEOUT || !acked || i == 0) e.retx |= one_at(i);
                    }
                    if (e.backoff < 15) e.backoff++;
                }
                r.res.set(VDL_R_TMR_BACKOFF_LSB, 4, e.backoff);
                r.res.set(VDL_R_TMR_RNR_DELAY_LSB, 16, e.rnr_delay);
                r.res.set(VDL_R_TMR_ACK_TIME_LSB, 16, e.ack_time);
                break;
            }
            case VDL_OP_TMR_RNR:
                r.ok = rts && in_flight != 0;
                r.res.set(VDL_R_TMR_FIRED, 1, r.ok);
                r.res.set(VDL_R_TMR_OUTSTANDING, 1, in_flight != 0);
                r.res.set(VDL_R_TMR_BACKOFF_LSB, 4, e.backoff);
                r.res.set(VDL_R_TMR_RNR_DELAY_LSB, 16, e.rnr_delay);
                r.res.set(VDL_R_TMR_ACK_TIME_LSB, 16, e.ack_time);
                if (r.ok) e.retx |= 1;
                break;
            case VDL_OP_TMR_ACK:
                r.ok = e.pkt_since_ack > 0 && !e.ack_pending;
                r.res.set(VDL_R_TMR_FIRED, 1, r.ok);
                r.res.set(VDL_R_TMR_ACK_QUEUE, 1, r.ok);
                r.res.set(VDL_R_TMR_ACK_TIME_LSB, 16, e.ack_time);
                if (r.ok) e.ack_pending = 1;
                break;
        }
    }

    // Receive request and ACK build
    void rx_op(Entry& e, const Op& op, uint64_t modify2, Rsp& r, std::deque<Evt>& evts) {
        if (op.op == VDL_OP_ACK_BUILD) {
            uint32_t kind = e.nak_pending ? VDL_ACKK_NAK : e.ack_pending ? VDL_ACKK_ACK : VDL_ACKK_NONE;
            r.ok = kind != VDL_ACKK_NONE;
            r.res.set(VDL_R_AB_KIND_LSB, VDL_ACKK_W, kind);
            r.res.set(VDL_R_AB_SYN_LSB, VDL_SYN_W, e.nak_pending ? e.nak_syn : 0);
            // A sequence NAK names EPSN when it is built
            bool named = e.nak_pending && e.nak_syn != VDL_SYN_SEQ_ERR;
            r.res.set(VDL_R_AB_PSN_LSB, 24, named ? e.nak_psn : e.epsn);
            r.res.set(VDL_R_AB_MSN_LSB, 24, e.rx_msn);
            r.res.set(VDL_R_AB_ECHO_TS_LSB, 32, e.echo_ts);
            r.res.set(VDL_R_AB_CLASS_LSB, VDL_CLASS_W, e.cls);
            u128 sack = 0;
            for (int i = 0; i < 128; i++)
                if (marked(e, psn_add(e.epsn, 1 + i))) sack |= one_at(i);
            r.res.set128(VDL_R_AB_SACK_LSB, sack);
            e.ack_pending = 0;
            e.nak_pending = 0;
            e.pkt_since_ack = 0;
            return;
        }

        uint32_t psn = op.arg.get(VDL_A_RX_PSN_LSB, 24);
        uint32_t ts = op.arg.get(VDL_A_RX_TS_LSB, 32);
        uint32_t count = op.arg.get(VDL_A_RX_COUNT_LSB, VDL_A_RX_COUNT_W);
        bool read = op.arg.get(VDL_A_RX_READ, 1);
        bool ack_req = op.arg.get(VDL_A_RX_ACK_REQ, 1);
        bool sr_end = op.arg.get(VDL_A_RX_SR_END, 1);
        bool check_ok = op.arg.get(VDL_A_RX_CHECK_OK, 1);
        uint32_t syn = op.arg.get(VDL_A_RX_SYN_LSB, VDL_SYN_W);
        uint32_t cause = op.arg.get(VDL_A_RX_CAUSE_LSB, VDL_ST_W);
        bool rnr = op.arg.get(VDL_A_RX_RNR, 1);

        uint32_t d = psn_sub(psn, e.epsn);
        uint32_t last_d = psn_sub(psn_add(psn, count), e.epsn + 1);
        bool straddle = read && d >= 0x800000 && last_d < 0x800000 && count > 0;
        uint32_t cls;
        if (d == 0 || straddle)
            cls = VDL_RXC_EXPECTED;
        else if (d < 128)
            cls = VDL_RXC_AHEAD;
        else if (d >= 0x800000)
            cls = VDL_RXC_DUPLICATE;
        else
            cls = VDL_RXC_OUTSIDE;

        uint32_t epsn_old = e.epsn;
        bool state_ok = e.state == VDL_QPS_RTR || e.state == VDL_QPS_RTS;
        bool accept = false, execute = false, ack_request = false, ack_timer = false;
        bool nak = false, error = false, echo = false;
        uint32_t drop = VDL_DROP_NOT_READY;
        bool was_pending = e.ack_pending;

        if (!state_ok) {
            drop = VDL_DROP_QP_STATE;
        } else if ((cls == VDL_RXC_EXPECTED || cls == VDL_RXC_AHEAD) && !check_ok) {
            nak = error = ack_request = true;
            e.nak_syn = syn;
            e.nak_psn = psn;
            to_error(e, cause);
        } else if (cls == VDL_RXC_EXPECTED) {
            echo = true;
            if (rnr) {
                ack_request = true;
                // An RNR NAK replaces an unsent RNR or sequence NAK, never a protection NAK
                if (!e.nak_pending || e.nak_syn == VDL_SYN_RNR || e.nak_syn == VDL_SYN_SEQ_ERR) {
                    nak = true;
                    e.nak_syn = VDL_SYN_RNR;
                    e.nak_psn = psn;
                }
            } else {
                accept = true;
                execute = read;
                uint32_t base = e.epsn & ~127u;
                bool filled = false;
                for (uint32_t x = e.epsn + 1; x < base + 256; x++)
                    if (marked(e, x & PSN_MASK)) filled = true;
                uint32_t next = psn_add(psn, count);
                // Every SEND or WRITE with immediate whose last PSN EPSN passes is counted
                uint32_t passed_ends = 0;
                while (psn_sub(next, base) < 256 && marked(e, next)) {
                    passed_ends += end_marked(e, next);
                    next = psn_add(next, 1);
                }
                if (psn_sub(next, base) >= 256) next = psn_add(base, 256);
                if ((next >> 7) != (e.epsn >> 7)) e.block_valid &= ~(1u << ((e.epsn >> 7) & 1));
                e.epsn = next;
                uint32_t pkt_next = e.pkt_since_ack < 31 ? e.pkt_since_ack + 1 : 31;
                if (pkt_next >= e.ack_count || ack_req || filled)
                    ack_request = true;
                else
                    ack_timer = e.pkt_since_ack == 0;
                e.pkt_since_ack = pkt_next;
                e.rx_msn = psn_add(e.rx_msn, sr_end + passed_ends);
            }
        } else if (cls == VDL_RXC_AHEAD) {
            echo = ack_request = true;
            int bank = (psn >> 7) & 1;
            bool held = (e.block_valid >> bank) & 1;
            bool already = marked(e, psn);
            int held_count = (e.block_valid & 1) + ((e.block_valid >> 1) & 1);
            bool can_alloc = false;
            if (!read && !rnr && !already && !held) {
                apply_frees(modify2);
                can_alloc = held_count < int(e.pool_cap) && alloc_allowed(e.cls, bank);
            }
            // An ahead READ request and a packet with no pool block record a sequence NAK,
            // unless a protection NAK is waiting
            bool protection = e.nak_pending && e.nak_syn != VDL_SYN_RNR && e.nak_syn != VDL_SYN_SEQ_ERR;
            bool sequence = false;
            if (read) {
                drop = VDL_DROP_OUTSIDE;
                sequence = true;
            } else if (rnr) {
                drop = VDL_DROP_NOT_READY;
            } else if (already) {
                drop = VDL_DROP_DUPLICATE;
            } else if (!held && !can_alloc) {
                drop = VDL_DROP_POOL;
                sequence = true;
            } else {
                accept = true;
                if (!held) {
                    int index = lowest_free(bank);
                    free_block[bank][index] = false;
                    used[e.cls][bank]++;
                    if (owner[bank][index] >= 0 && owner[bank][index] != int(op.qpn)) handovers++;
                    owner[bank][index] = op.qpn;
                    block[bank][index] = 0;
                    ends[bank][index] = 0;
                    if (bank)
                        e.block_odd = (index << 1) | 1;
                    else
                        e.block_even = index << 1;
                    e.block_valid |= 1u << bank;
                    evts.push_back({op.qpn, uint32_t(used[e.cls][0] + used[e.cls][1])});
                }
                int index = (bank ? e.block_odd : e.block_even) >> 1;
                block[bank][index] |= one_at(psn & 127);
                if (sr_end) ends[bank][index] |= one_at(psn & 127);
            }
            if (sequence && !protection) {
                nak = true;
                e.nak_syn = VDL_SYN_SEQ_ERR;
                e.nak_psn = psn;
            }
        } else if (cls == VDL_RXC_DUPLICATE) {
            echo = ack_request = true;
            drop = VDL_DROP_DUPLICATE;
            execute = read && check_ok && psn_sub(e.epsn, psn) <= 128;
        } else {
            drop = VDL_DROP_OUTSIDE;
        }

        if (nak) e.nak_pending = 1;
        if (ack_request) e.ack_pending = 1;
        if (echo) e.echo_ts = ts;

        r.ok = accept;
        r.res.set(VDL_R_RX_CLASS_LSB, VDL_RXC_W, cls);
        r.res.set(VDL_R_RX_ACCEPT, 1, accept);
        r.res.set(VDL_R_RX_EXECUTE, 1, execute);
        r.res.set(VDL_R_RX_ACK_QUEUE, 1, ack_request && !was_pending);
        r.res.set(VDL_R_RX_ACK_TIMER, 1, ack_timer);
        r.res.set(VDL_R_RX_NAK, 1, nak);
        r.res.set(VDL_R_RX_TO_ERROR, 1, error);
        r.res.set(VDL_R_RX_DROP_LSB, VDL_DROP_W, accept ? VDL_DROP_NOT_READY : drop);
        r.res.set(VDL_R_RX_EPSN_OLD_LSB, 24, epsn_old);
        r.res.set(VDL_R_RX_EPSN_NEW_LSB, 24, e.epsn);
        r.res.set(VDL_R_RX_ACK_TIME_LSB, 16, e.ack_time);
        r.res.set(VDL_R_RX_STATE_LSB, VDL_QPS_W, e.state);
    }

    // ACK, NAK and READ response
    void ack_op(Entry& e, const Op& op, Rsp& r) {
        uint32_t psn = op.arg.get(VDL_A_ACK_PSN_LSB, 24);
        uint32_t echo = op.arg.get(VDL_A_ACK_ECHO_TS_LSB, 32);
        uint32_t syn = op.arg.get(VDL_A_ACK_SYN_LSB, VDL_SYN_W);
        u128 ack_sack = op.arg.get128(VDL_A_ACK_SACK_LSB);
        bool is_rdresp = op.op == VDL_OP_ACK_RDRESP;
        uint32_t in_flight = psn_sub(e.next_psn, e.una);
        uint32_t adv = psn_sub(psn, e.una);
        uint32_t una_old = e.una;

        bool ok;
        u128 sack = e.sack, rdresp = e.rdresp;
        // UNA is the lower of the highest cumulative PSN and the first awaited READ PSN
        uint32_t move, cum, cum_high;
        if (is_rdresp) {
            ok = e.state == VDL_QPS_RTS && adv < in_flight && bit_of(e.rdresp, adv);
            sack |= one_at(adv);
            rdresp &= ~one_at(adv);
            cum_high = std::max(e.cum_offset, adv + 1);
            cum = 0;
        } else if (op.op == VDL_OP_ACK_NAK) {
            ok = e.state == VDL_QPS_RTS && adv <= in_flight;
            cum_high = e.cum_offset;
            cum = 0;
        } else {
            ok = e.state == VDL_QPS_RTS && adv <= in_flight;
            cum_high = std::max(e.cum_offset, adv);
        }
        uint32_t first = 0;
        while (first < 128 && !bit_of(rdresp, first)) first++;
        if (is_rdresp) {
            move = std::min(first, cum_high);
        } else if (op.op == VDL_OP_ACK_NAK) {
            move = 0;
        } else {
            move = std::min(first, adv);
            cum = adv - move;
        }
        uint32_t cum_left = cum_high - move;

        u128 marks = 0;
        uint32_t cause = e.loss_mode == VDL_LOSS_BITMAP ? VDL_RETX_BITMAP : VDL_RETX_DUPACK;
        bool error = false;
        int mark_count = 0;
        Entry n = e;
        if (ok) {
            uint32_t left = in_flight - move;
            u128 sack_new = 0, rdresp_new = 0, retx_new = 0;
            for (uint32_t i = 0; i < 128; i++) {
                uint32_t src = i + move;
                bool s = bit_of(sack, src) || i < cum_left ||
                         (op.op == VDL_OP_ACK_ACK && e.loss_mode != VDL_LOSS_TIMEOUT && i >= cum + 1 &&
                          bit_of(ack_sack, i - cum - 1));
                if (s && i < left) sack_new |= one_at(i);
                if (bit_of(rdresp, src)) rdresp_new |= one_at(i);
                if (bit_of(e.retx, src)) retx_new |= one_at(i);
            }
            u128 done = sack_new & ~rdresp_new;
            u128 retx_kept = retx_new & ~done;
            n.una = psn_add(e.una, move);
            n.sack = sack_new;
            n.rdresp = rdresp_new;
            n.cum_offset = cum_left;
            bool progress = move > 0;
            if (progress) n.retry_cnt = n.rnr_cnt = n.backoff = 0;

            bool ack = op.op == VDL_OP_ACK_ACK;
            u128 una_mark = (!bit_of(done, 0) && left > 0) ? 1 : 0;
            bool recovering = e.in_recovery && psn_sub(e.recovery_psn, e.una) < in_flight;
            bool over = psn_sub(e.recovery_psn, e.una) < move;
            if (e.loss_mode == VDL_LOSS_DUPACK && (ack || is_rdresp) && e.in_recovery &&
                (!recovering || (progress && over)))
                n.in_recovery = 0;
            if (e.loss_mode == VDL_LOSS_DUPACK && ack) {
                if (progress) {
                    n.dupack_cnt = 0;
                    if (recovering && !over) marks = una_mark;
                } else if (adv == 0 && in_flight != 0 && !recovering) {
                    uint32_t next = e.dupack_cnt < 15 ? e.dupack_cnt + 1 : 15;
                    if (next >= e.dupack_thr) {
                        marks = una_mark;
                        n.dupack_cnt = 0;
                        n.in_recovery = 1;
                        n.recovery_psn = psn_add(e.next_psn, -1);
                    } else {
                        n.dupack_cnt = next;
                    }
                }
            }
            // Outside an open round every ACK qualifies. The round closes on an ACK that
            // echoes a packet sent at or after the round time, or once nothing is outstanding.
            bool echo_current = ((echo - e.round_ts) >> 31) == 0;
            if (e.loss_mode == VDL_LOSS_BITMAP && ((ack && echo_current) || left == 0))
                n.in_recovery = 0;
            if (e.loss_mode == VDL_LOSS_BITMAP && ack && !echo_current)
                (e.in_recovery ? open_round_acks : closed_round_acks)++;
            if (e.loss_mode == VDL_LOSS_BITMAP && ack && (!e.in_recovery || echo_current)) {
                int high = 0;
                for (int i = 0; i < 128; i++)
                    if (bit_of(ack_sack, i)) high = std::max(high, int(cum) + 1 + i);
                for (int i = 0; i < 128; i++)
                    if (bit_of(e.sack, i) && uint32_t(i) >= adv)
                        high = std::max(high, i - int(move));
                for (int i = 0; i < high && i < int(left); i++)
                    if (!bit_of(done, i)) marks |= one_at(i);
            }
            if (op.op == VDL_OP_ACK_NAK) {
                if (syn == VDL_SYN_SEQ_ERR) {
                    if (adv < left && !bit_of(done, adv)) marks = one_at(adv);
                } else if (syn == VDL_SYN_RNR) {
                    cause = VDL_RETX_RNR;
                    uint32_t rnr_next = (progress ? 0 : e.rnr_cnt) + 1;
                    if (rnr_next > e.rnr_limit)
                        error = true;
                    else
                        n.rnr_cnt = rnr_next;
                    if (error) to_error(n, VDL_ST_RNR_EXCEEDED);
                } else if (syn == VDL_SYN_REMOTE_ACCESS) {
                    error = true;
                    to_error(n, VDL_ST_REMOTE_ACCESS);
                } else if (syn == VDL_SYN_INVALID_REQ) {
                    error = true;
                    to_error(n, VDL_ST_REMOTE_INVALID);
                }
            }
            mark_count = popcount128(marks & ~retx_kept);
            n.retx = retx_kept | marks;
            e = n;
        }
        r.ok = ok;
        r.res.set(VDL_R_ACK_UNA_OLD_LSB, 24, una_old);
        r.res.set(VDL_R_ACK_UNA_NEW_LSB, 24, e.una);
        r.res.set(VDL_R_ACK_NEXT_PSN_LSB, 24, e.next_psn);
        r.res.set(VDL_R_ACK_PROGRESS, 1, ok && move > 0);
        r.res.set(VDL_R_ACK_RETX_SET, 1, mark_count > 0);
        r.res.set(VDL_R_ACK_ALL_ACKED, 1, e.una == e.next_psn);
        r.res.set(VDL_R_ACK_TO_ERROR, 1, error);
        r.res.set(VDL_R_ACK_RNR, 1, ok && op.op == VDL_OP_ACK_NAK && syn == VDL_SYN_RNR);
        r.res.set(VDL_R_ACK_RTT_VALID, 1, ok && move > 0 && echo != 0);
        r.res.set(VDL_R_ACK_RETX_CAUSE_LSB, VDL_RETX_CAUSE_W,
                  (op.op == VDL_OP_ACK_NAK && syn == VDL_SYN_RNR) ? VDL_RETX_RNR : cause);
        r.res.set(VDL_R_ACK_RETX_COUNT_LSB, 8, mark_count);
        r.res.set(88, 16, e.rnr_delay);
    }

    // Maintenance
    void mt_op(Entry& e, const Op& op, Rsp& r) {
        uint32_t status = VDL_CST_OK;
        error_nak = false;
        queue_nak = false;
        stale_error = false;
        covered_error = false;
        if (op.op == VDL_OP_MT_MODIFY) {
            const Bits& a = op.arg;
            uint32_t mask = a.get(VDL_A_MQ_MASK_LSB, 8);
            uint32_t target = a.get(VDL_A_MQ_STATE_LSB, 3);
            uint32_t mtu = a.get(VDL_A_MQ_MTU_LSB, 3);
            uint32_t cap = a.get(VDL_A_MQ_POOL_CAP_LSB, 2);
            uint32_t mode = a.get(VDL_A_MQ_LOSS_MODE_LSB, 2);
            uint32_t thr = a.get(VDL_A_MQ_DUPACK_LSB, 4);
            uint32_t ack_count = a.get(VDL_A_MQ_ACK_COUNT_LSB, 5);
            bool setup = e.state == VDL_QPS_RESET || e.state == VDL_QPS_INIT;
            if (mask & (1 << VDL_MQ_STATE)) {
                bool good = false;
                if (target == VDL_QPS_RESET) {
                    if (e.state == VDL_QPS_ERROR)
                        status = e.drained ? VDL_CST_OK : VDL_CST_NOT_DRAINED;
                    else
                        good = e.state != VDL_QPS_RTS;
                } else if (target == VDL_QPS_INIT) {
                    good = e.state == VDL_QPS_RESET;
                } else if (target == VDL_QPS_RTR) {
                    good = e.state == VDL_QPS_INIT;
                } else if (target == VDL_QPS_RTS) {
                    good = e.state == VDL_QPS_RTR;
                } else if (target == VDL_QPS_ERROR) {
                    good = true;
                }
                if (!(target == VDL_QPS_RESET && e.state == VDL_QPS_ERROR))
                    status = good ? VDL_CST_OK : VDL_CST_BAD_STATE;
            }
            uint32_t setup_mask = (1 << VDL_MQ_SQ) | (1 << VDL_MQ_RQ) | (1 << VDL_MQ_BASIC) |
                                  (1 << VDL_MQ_PSN);
            bool path_ok = setup || e.state == VDL_QPS_RTR;
            uint32_t live_mask = (1 << VDL_MQ_LOSS) | (1 << VDL_MQ_ACK);
            if (status == VDL_CST_OK) {
                if (((mask & setup_mask) && !setup) || ((mask & (1 << VDL_MQ_PATH)) && !path_ok) ||
                    ((mask & live_mask) && e.state == VDL_QPS_ERROR))
                    status = VDL_CST_BAD_FIELD;
            }
            if (status == VDL_CST_OK) {
                if (((mask >> VDL_MQ_BASIC) & 1) && (mtu > 4 || cap == 3)) status = VDL_CST_BAD_ARG;
                if (((mask >> VDL_MQ_LOSS) & 1) && (mode == 3 || thr == 0)) status = VDL_CST_BAD_ARG;
                if (((mask >> VDL_MQ_ACK) & 1) && (ack_count == 0 || ack_count > 16))
                    status = VDL_CST_BAD_ARG;
            }
            r.ok = status == VDL_CST_OK;
            if (r.ok) {
                if (mask & (1 << VDL_MQ_STATE)) {
                    if (target == VDL_QPS_RESET) {
                        Entry cleared;
                        cleared.cls = e.cls;
                        cleared.pd = e.pd;
                        cleared.send_cq = e.send_cq;
                        cleared.recv_cq = e.recv_cq;
                        cleared.mtu = e.mtu;
                        cleared.loss_mode = e.loss_mode;
                        cleared.dupack_thr = e.dupack_thr;
                        cleared.retry_limit = e.retry_limit;
                        cleared.rnr_limit = e.rnr_limit;
                        cleared.ack_count = e.ack_count;
                        cleared.ack_time = e.ack_time;
                        cleared.pool_cap = e.pool_cap;
                        cleared.rnr_delay = e.rnr_delay;
                        e = cleared;
                    } else if (target == VDL_QPS_ERROR) {
                        to_error(e, VDL_ST_HOST_REQUEST);
                    }
                    e.state = target;
                }
                if (mask & (1 << VDL_MQ_BASIC)) {
                    e.mtu = mtu;
                    e.cls = a.get(VDL_A_MQ_CLASS_LSB, 3);
                    e.send_cq = a.get(VDL_A_MQ_SEND_CQ_LSB, 6);
                    e.recv_cq = a.get(VDL_A_MQ_RECV_CQ_LSB, 6);
                    e.pool_cap = cap;
                    e.pd = a.get(VDL_A_MQ_PD_LSB, 16);
                }
                if (mask & (1 << VDL_MQ_LOSS)) {
                    e.loss_mode = mode;
                    e.dupack_thr = thr;
                    e.retry_limit = a.get(VDL_A_MQ_RETRY_LSB, 3);
                    e.rnr_limit = a.get(VDL_A_MQ_RNR_LIMIT_LSB, 3);
                    e.rnr_delay = a.get(VDL_A_MQ_RNR_DELAY_LSB, 16);
                    e.dupack_cnt = 0;
                    e.in_recovery = 0;
                }
                if (mask & (1 << VDL_MQ_ACK)) {
                    e.ack_count = ack_count;
                    e.ack_time = a.get(VDL_A_MQ_ACK_TIME_LSB, 16);
                }
                if (mask & (1 << VDL_MQ_PSN)) {
                    e.next_psn = e.una = a.get(VDL_A_MQ_SEND_PSN_LSB, 24);
                    e.cum_offset = 0;
                    e.epsn = a.get(VDL_A_MQ_RECV_PSN_LSB, 24);
                }
            }
        } else if (op.op == VDL_OP_MT_ERROR) {
            r.ok = 1;
            // A report with a syndrome NAKs the named PSN while the QP still answers requests
            uint32_t syn = op.arg.get(VDL_A_ERR_SYN_LSB, VDL_SYN_W);
            bool nak = syn != VDL_SYN_NONE && (e.state == VDL_QPS_RTR || e.state == VDL_QPS_RTS);
            error_nak = nak;
            queue_nak = nak && !e.ack_pending;
            // A syndrome report for a QP that has left RTR and RTS belongs to a connection
            // that is gone, and changes nothing. Nor does any report for a QP in RESET.
            bool stale = (syn != VDL_SYN_NONE && e.state != VDL_QPS_RTR &&
                          e.state != VDL_QPS_RTS && e.state != VDL_QPS_ERROR) ||
                         e.state == VDL_QPS_RESET;
            stale_error = stale;
            // A resend's failure is dropped once UNA has passed its PSN
            uint32_t past = psn_sub(e.una, op.arg.get(VDL_A_ERR_PSN_LSB, VDL_PSN_W));
            covered_error = op.arg.get(VDL_A_ERR_RESEND, 1) && past != 0 && past < (1u << 23);
            stale = stale || covered_error;
            if (!stale) to_error(e, op.arg.get(VDL_A_ERR_CAUSE_LSB, VDL_ST_W));
            if (nak) {
                e.nak_pending = 1;
                e.nak_syn = syn;
                e.nak_psn = op.arg.get(VDL_A_ERR_PSN_LSB, VDL_PSN_W);
                e.ack_pending = 1;
            }
        } else if (op.op == VDL_OP_MT_DRAINED) {
            r.ok = e.state == VDL_QPS_ERROR;
            if (r.ok) e.drained = 1;
        } else {
            r.ok = 1;
        }
        r.res.set(VDL_R_MQ_STATUS_LSB, 4, status);
        r.res.set(VDL_R_MQ_STATE_LSB, 3, e.state);
        r.res.set(VDL_R_MQ_CAUSE_LSB, 4, e.err_cause);
        r.res.set(VDL_R_MQ_DRAINED, 1, e.drained);
        r.res.set(VDL_R_MQ_NEXT_PSN_LSB, 24, e.next_psn);
        r.res.set(VDL_R_MQ_UNA_LSB, 24, e.una);
        r.res.set(VDL_R_MQ_EPSN_LSB, 24, e.epsn);
        r.res.set(VDL_R_MQ_RETRY_CNT_LSB, 3, e.retry_cnt);
        r.res.set(VDL_R_MQ_CLASS_LSB, 3, e.cls);
        r.res.set(VDL_R_MQ_ACK_QUEUE, 1, queue_nak);
    }

    Bits snapshot(uint32_t qpn) {
        const Entry& e = entry[qpn];
        Bits s(SNAP_WORDS);
        Bits p = e.pack();
        for (int i = 0; i < ENTRY_WORDS; i++) s.w[i] = p.w[i];
        s.set128(VDL_CX_W, held_block(e, 0));
        s.set128(VDL_CX_W + 128, held_block(e, 1));
        return s;
    }

    // Apply one granted op; returns the response and the broadcast it causes
    void apply(const Op& op, uint32_t now, uint64_t grant, Rsp& r, bool& upd, Upd& u,
               std::deque<Evt>& evts) {
        uint64_t modify2 = modify2_cycle(op.qpn, grant);
        apply_frees(modify2);
        Entry& e = entry[op.qpn];
        Entry before = e;
        r.qpn = op.qpn;
        r.op = op.op;
        r.tag = op.tag;
        switch (op.op) {
            case VDL_OP_TX_NEW:
            case VDL_OP_TX_RETX:
            case VDL_OP_TX_VALIDATE:
            case VDL_OP_TX_RDRESP:
            case VDL_OP_TMR_RTO:
            case VDL_OP_TMR_RNR:
            case VDL_OP_TMR_ACK:
                tx_op(e, op, now, r);
                break;
            case VDL_OP_RX_REQ:
            case VDL_OP_ACK_BUILD:
                rx_op(e, op, modify2, r, evts);
                break;
            case VDL_OP_ACK_ACK:
            case VDL_OP_ACK_NAK:
            case VDL_OP_ACK_RDRESP:
                ack_op(e, op, r);
                break;
            default:
                mt_op(e, op, r);
                break;
        }
        release_blocks(before, e, modify2);
        upd = e.state != before.state || e.cls != before.cls || e.una != before.una ||
              e.next_psn != before.next_psn || e.epsn != before.epsn || e.retx != before.retx;
        u.qpn = op.qpn;
        u.state = e.state;
        u.cls = e.cls;
        u.window_open = e.state == VDL_QPS_RTS && psn_sub(e.next_psn, e.una) < 128;
        u.retx_pending = e.retx != 0;
        u.una = e.una;
        u.next_psn = e.next_psn;
        u.epsn = e.epsn;
        u.to_error = e.state == VDL_QPS_ERROR && before.state != VDL_QPS_ERROR;
        u.cause = e.err_cause;
    }
};

// Test case settings
struct Case {
    std::string name;
    uint32_t seed;
    int cycles;
    int resets;          // resets in mid-traffic
    bool tight_pool;     // small class limits, so ahead packets meet a full pool
    int errors_per_10k;  // error requests per 10,000 cycles
    bool quiet_wrap = false;  // scripted bitmap rounds across long quiet times instead of random ops
    bool drain_busy = false;  // scripted drain reports of a QP that vdl_mpt still shows busy
    bool msn_ahead = false;   // scripted messages that end ahead of EPSN, then the ACK's count
    bool reset_reports = false;  // scripted error reports of every port for a QP in RESET
};

static std::unique_ptr<VerilatedContext> context;

class Bench {
   public:
    Bench(const Case& c) : cfg(c), rng(c.seed) {
        top.reset(new Vvdl_ctx(context.get()));
        model.reset(new Model());
        qpns = {5, 6, 7, 1023};
    }

    int run();

   private:
    Case cfg;
    std::mt19937 rng;
    std::unique_ptr<Vvdl_ctx> top;
    std::unique_ptr<Model> model;
    std::vector<uint32_t> qpns;
    uint64_t cycle = 0;
    uint32_t now = 0;
    int errors = 0;
    int checks = 0;
    bool scripted = false;
    int busy_qpn = -1;  // vdl_mpt has a page-list read of this QP out
    int busy_checks = 0;  // cycles in which the busy QP was asked about

    Op pending[9];
    bool busy[9] = {};
    std::deque<Rsp> expect_rsp[6];
    std::deque<Bits> expect_snap;
    std::deque<Upd> expect_upd;
    std::deque<Evt> expect_evt;
    std::deque<uint32_t> expect_ackq;
    uint32_t tag_next[9] = {};
    bool seen_rsp[5] = {};
    Bits seen_res[5];

    // Coverage of the model's outcomes
    int op_count[16][2] = {};
    int rx_class[4] = {};
    int rx_drop[16] = {};
    int sequence_naks = 0;
    int error_naks = 0;
    int stale_errors = 0;
    int covered_errors = 0;
    int error_nak_pushes = 0;
    int allocs = 0;
    int same_qp_back_to_back = 0;

    uint32_t rnd(uint32_t n) { return n ? rng() % n : 0; }
    bool chance(int percent) { return int(rnd(100)) < percent; }

    void fail(const char* what, uint32_t qpn) {
        if (errors < 20)
            printf("  mismatch at cycle %llu: %s (qpn %u)\n", (unsigned long long)cycle, what, qpn);
        errors++;
    }

    uint32_t pick_qpn() { return chance(3) ? rnd(VDL_NUM_QP) : qpns[rnd(qpns.size())]; }

    void config_pool() {
        for (int c = 0; c < VDL_NUM_CLASS; c++) {
            int resv = cfg.tight_pool ? (c == 7 ? 126 : int(rnd(2))) : int(rnd(4));
            int limit = cfg.tight_pool ? int(rnd(3)) : 64 + int(rnd(128));
            model->resv[c] = resv;
            model->limit[c] = limit;
        }
    }

    void drive_config() {
        VlWide<3>& limit = top->host_cfg_pool_limit;
        Bits r(2), l(3);
        for (int c = 0; c < VDL_NUM_CLASS; c++) {
            r.set(c * 8, 8, model->resv[c]);
            l.set(c * 9, 9, model->limit[c]);
        }
        top->host_cfg_pool_resv = (uint64_t(r.w[1]) << 32) | r.w[0];
        for (int i = 0; i < 3; i++) limit[i] = l.w[i];
    }

    // Request generators, steered by the model's view of the QP
    Op gen_tx() {
        Op o;
        o.client = 3;
        o.qpn = pick_qpn();
        const Entry& e = model->entry[o.qpn];
        int k = rnd(100);
        if (k < 50) {
            o.op = VDL_OP_TX_NEW;
            bool read = chance(15);
            o.arg.set(VDL_A_NEW_COUNT_LSB, 5, read ? 1 + rnd(16) : 1);
            o.arg.set(VDL_A_NEW_READ, 1, read);
            o.arg.set(VDL_A_NEW_SR, 1, chance(30));
            o.arg.set(VDL_A_NEW_MSG_START, 1, chance(50));
        } else if (k < 70) {
            o.op = VDL_OP_TX_RETX;
        } else if (k < 92) {
            o.op = VDL_OP_TX_VALIDATE;
            uint32_t in_flight = psn_sub(e.next_psn, e.una);
            o.arg.set(VDL_A_VAL_PSN_LSB, 24, psn_add(e.una, int(rnd(in_flight + 4)) - 2));
        } else {
            o.op = VDL_OP_TX_RDRESP;
        }
        return o;
    }

    Op gen_rx() {
        Op o;
        o.client = 0;
        o.qpn = pick_qpn();
        const Entry& e = model->entry[o.qpn];
        o.op = VDL_OP_RX_REQ;
        int k = rnd(100);
        int64_t delta;
        if (k < 40)
            delta = 0;
        else if (k < 65)
            delta = 1 + rnd(10);
        else if (k < 75)
            delta = 11 + rnd(117);
        else if (k < 80)
            delta = 128 + rnd(100);
        else if (k < 95)
            delta = -1 - int(rnd(12));
        else
            delta = rnd(1 << 24);
        bool read = chance(10);
        uint32_t count = read ? 1 + rnd(16) : 1;
        if (read && delta < 0 && chance(50)) delta = -int64_t(rnd(count));
        o.arg.set(VDL_A_RX_PSN_LSB, 24, psn_add(e.epsn, delta));
        o.arg.set(VDL_A_RX_TS_LSB, 32, now - rnd(50));
        o.arg.set(VDL_A_RX_COUNT_LSB, 5, count);
        o.arg.set(VDL_A_RX_READ, 1, read);
        o.arg.set(VDL_A_RX_ACK_REQ, 1, chance(10));
        o.arg.set(VDL_A_RX_MSG_END, 1, chance(20));
        o.arg.set(VDL_A_RX_SR_END, 1, chance(20));
        o.arg.set(VDL_A_RX_CHECK_OK, 1, rnd(1000) >= 3);
        o.arg.set(VDL_A_RX_SYN_LSB, 3, 1 + rnd(4));
        o.arg.set(VDL_A_RX_CAUSE_LSB, 4, VDL_ST_LOCAL_PROTECTION);
        o.arg.set(VDL_A_RX_RNR, 1, chance(3));
        return o;
    }

    Op gen_ack() {
        Op o;
        o.client = 1;
        o.qpn = pick_qpn();
        const Entry& e = model->entry[o.qpn];
        uint32_t in_flight = psn_sub(e.next_psn, e.una);
        int k = rnd(100);
        if (k < 30) {
            o.op = VDL_OP_ACK_BUILD;
            return o;
        }
        uint32_t offset = chance(90) ? rnd(in_flight + 1) : in_flight + 1 + rnd(3);
        if (chance(5)) offset = -1 - int(rnd(3));
        uint32_t psn = psn_add(e.una, int32_t(offset));
        u128 sack = 0;
        if (chance(60)) {
            int density = 1 + rnd(30);
            for (int i = 0; i + offset + 1 < in_flight && i < 128; i++)
                if (int(rnd(100)) < density) sack |= one_at(i);
        }
        uint32_t echo = chance(50) ? e.round_ts + rnd(100) : e.round_ts - rnd(100);
        if (chance(5)) echo = 0;
        if (k < 75) {
            o.op = VDL_OP_ACK_ACK;
        } else if (k < 85) {
            o.op = VDL_OP_ACK_NAK;
            int s = rnd(10);
            o.arg.set(VDL_A_ACK_SYN_LSB, 3, s < 6 ? VDL_SYN_SEQ_ERR : VDL_SYN_RNR);
            if (chance(4)) o.arg.set(VDL_A_ACK_SYN_LSB, 3, rnd(8));
        } else {
            o.op = VDL_OP_ACK_RDRESP;
            // prefer a PSN that awaits its response
            for (int tries = 0; tries < 4 && e.rdresp; tries++) {
                uint32_t i = rnd(128);
                if (bit_of(e.rdresp, i)) {
                    psn = psn_add(e.una, i);
                    break;
                }
            }
        }
        o.arg.set(VDL_A_ACK_PSN_LSB, 24, psn);
        o.arg.set(VDL_A_ACK_ECHO_TS_LSB, 32, echo);
        o.arg.set128(VDL_A_ACK_SACK_LSB, sack);
        return o;
    }

    Op gen_tmr() {
        Op o;
        o.client = 2;
        o.qpn = pick_qpn();
        int k = rnd(100);
        o.op = k < 40 ? VDL_OP_TMR_RTO : k < 60 ? VDL_OP_TMR_RNR : VDL_OP_TMR_ACK;
        return o;
    }

    Op modify(uint32_t qpn, uint32_t mask, uint32_t target) {
        Op o;
        o.client = 4;
        o.qpn = qpn;
        o.op = VDL_OP_MT_MODIFY;
        o.arg.set(VDL_A_MQ_MASK_LSB, 8, mask);
        o.arg.set(VDL_A_MQ_STATE_LSB, 3, target);
        o.arg.set(VDL_A_MQ_MTU_LSB, 3, rnd(5));
        o.arg.set(VDL_A_MQ_CLASS_LSB, 3, cfg.tight_pool ? 1 + rnd(2) : rnd(8));
        o.arg.set(VDL_A_MQ_SEND_CQ_LSB, 6, rnd(64));
        o.arg.set(VDL_A_MQ_RECV_CQ_LSB, 6, rnd(64));
        o.arg.set(VDL_A_MQ_POOL_CAP_LSB, 2, rnd(3));
        o.arg.set(VDL_A_MQ_PD_LSB, 16, rnd(65536));
        o.arg.set(VDL_A_MQ_LOSS_MODE_LSB, 2, rnd(3));
        o.arg.set(VDL_A_MQ_DUPACK_LSB, 4, 1 + rnd(15));
        o.arg.set(VDL_A_MQ_RETRY_LSB, 3, 2 + rnd(6));
        o.arg.set(VDL_A_MQ_RNR_LIMIT_LSB, 3, 2 + rnd(6));
        o.arg.set(VDL_A_MQ_RNR_DELAY_LSB, 16, rnd(65536));
        o.arg.set(VDL_A_MQ_ACK_COUNT_LSB, 5, 1 + rnd(16));
        o.arg.set(VDL_A_MQ_ACK_TIME_LSB, 16, rnd(65536));
        // PSNs near the top of the space, so windows wrap
        o.arg.set(VDL_A_MQ_SEND_PSN_LSB, 24, chance(50) ? PSN_MASK - rnd(200) : rnd(1 << 24));
        o.arg.set(VDL_A_MQ_RECV_PSN_LSB, 24, chance(50) ? PSN_MASK - rnd(200) : rnd(1 << 24));
        return o;
    }

    Op gen_host() {
        // QPs that are not sending yet come first
        uint32_t qpn = pick_qpn();
        for (uint32_t candidate : qpns)
            if (model->entry[candidate].state != VDL_QPS_RTS && chance(70)) qpn = candidate;
        const Entry& e = model->entry[qpn];
        uint32_t setup = (1 << VDL_MQ_STATE) | (1 << VDL_MQ_BASIC) | (1 << VDL_MQ_LOSS) |
                         (1 << VDL_MQ_ACK) | (1 << VDL_MQ_PSN);
        int k = rnd(100);
        if (k < 10) {
            Op o;
            o.client = 4;
            o.qpn = qpn;
            o.op = k < 5 ? VDL_OP_MT_QUERY : VDL_OP_MT_DRAINED;
            return o;
        }
        if (k < 20) {
            // anything at all, mostly refused
            Op o = modify(qpn, rnd(256), rnd(8));
            if (chance(30)) o.arg.set(VDL_A_MQ_MTU_LSB, 3, 5 + rnd(3));
            if (chance(30)) o.arg.set(VDL_A_MQ_ACK_COUNT_LSB, 5, chance(50) ? 0 : 17 + rnd(15));
            if (chance(30)) o.arg.set(VDL_A_MQ_DUPACK_LSB, 4, 0);
            return o;
        }
        switch (e.state) {
            case VDL_QPS_RESET:
                return modify(qpn, setup, VDL_QPS_INIT);
            case VDL_QPS_INIT:
                return modify(qpn, 1 << VDL_MQ_STATE, VDL_QPS_RTR);
            case VDL_QPS_RTR:
                return modify(qpn, 1 << VDL_MQ_STATE, VDL_QPS_RTS);
            case VDL_QPS_ERROR: {
                if (!e.drained) {
                    Op o;
                    o.client = 4;
                    o.qpn = qpn;
                    o.op = chance(80) ? VDL_OP_MT_DRAINED : VDL_OP_MT_QUERY;
                    return o;
                }
                return modify(qpn, 1 << VDL_MQ_STATE, VDL_QPS_RESET);
            }
            default:
                if (chance(2)) return modify(qpn, 1 << VDL_MQ_STATE, VDL_QPS_ERROR);
                return modify(qpn, chance(50) ? 1 << VDL_MQ_LOSS : 1 << VDL_MQ_ACK, 0);
        }
    }

    Op gen(int client) {
        Op o;
        switch (client) {
            case 0:
                o = gen_rx();
                break;
            case 1:
                o = gen_ack();
                break;
            case 2:
                o = gen_tmr();
                break;
            case 3:
                o = gen_tx();
                break;
            case 4:
                o = gen_host();
                break;
            case 5:
                o.client = 5;
                o.qpn = pick_qpn();
                o.op = VDL_OP_MT_QUERY;
                break;
            default:
                o.client = client;
                o.qpn = pick_qpn();
                o.op = VDL_OP_MT_ERROR;
                o.arg.set(VDL_A_ERR_CAUSE_LSB, 4, 1 + rnd(11));
                // READ-response source failures of vdl_sq carry a NAK
                if (client == 7 && chance(60)) {
                    o.arg.set(VDL_A_ERR_SYN_LSB, VDL_SYN_W, VDL_SYN_REMOTE_ACCESS);
                    o.arg.set(VDL_A_ERR_PSN_LSB, VDL_PSN_W, rnd(1 << 24));
                    // mostly a QP that answers requests and owes no ACK yet
                    for (uint32_t candidate : qpns) {
                        const Entry& e = model->entry[candidate];
                        if ((e.state == VDL_QPS_RTR || e.state == VDL_QPS_RTS) && !e.ack_pending &&
                            chance(70))
                            o.qpn = candidate;
                    }
                } else if (client == 7 && chance(50)) {
                    // A resend's failure of a QP in RTS, mostly with a PSN that UNA has
                    // passed, so that few of them end the QP
                    for (uint32_t candidate : qpns)
                        if (model->entry[candidate].state == VDL_QPS_RTS && chance(70))
                            o.qpn = candidate;
                    const Entry& e = model->entry[o.qpn];
                    uint32_t psn = chance(90) ? e.una - 1 - rnd(4) : e.una + rnd(4);
                    o.arg.set(VDL_A_ERR_RESEND, 1, 1);
                    o.arg.set(VDL_A_ERR_PSN_LSB, VDL_PSN_W, psn & PSN_MASK);
                }
                break;
        }
        o.tag = tag_next[client]++ & 0xFF;
        return o;
    }

    void drive_requests();
    void sample_outputs();
    void accept_requests();
    void clear_traffic();
    void tick();
    Bits issue(Op o);
    void quiet_wrap();
    void drain_busy();
    void msn_ahead();
    void reset_reports();
};

void Bench::clear_traffic() {
    for (int c = 0; c < 9; c++) busy[c] = false;
    for (auto& q : expect_rsp) q.clear();
    expect_snap.clear();
    expect_upd.clear();
    expect_evt.clear();
    expect_ackq.clear();
}

// Offer rates per client, in percent per idle cycle
static const int offer_rate[9] = {40, 30, 8, 50, 10, 2, 0, 0, 0};

void Bench::drive_requests() {
    for (int c = 0; c < 9; c++) {
        if (!busy[c]) {
            int rate = offer_rate[c];
            if (c >= 6) rate = 0;
            bool go = rate > 0 && chance(rate);
            if (c >= 6 && int(rnd(10000)) < cfg.errors_per_10k) go = true;
            if (scripted) go = false;
            if (go) {
                pending[c] = gen(c);
                busy[c] = true;
            }
        }
    }
    auto put_arg = [](VlWide<ARG_WORDS>& w, const Bits& b) {
        for (int i = 0; i < ARG_WORDS; i++) w[i] = b.w[i];
    };
    top->rxo_ctx_req_valid = busy[0];
    top->rxo_ctx_req_qpn = pending[0].qpn;
    top->rxo_ctx_req_op = pending[0].op;
    top->rxo_ctx_req_tag = pending[0].tag;
    put_arg(top->rxo_ctx_req_arg, pending[0].arg);
    top->loss_ctx_req_valid = busy[1];
    top->loss_ctx_req_qpn = pending[1].qpn;
    top->loss_ctx_req_op = pending[1].op;
    top->loss_ctx_req_tag = pending[1].tag;
    put_arg(top->loss_ctx_req_arg, pending[1].arg);
    top->tmr_ctx_req_valid = busy[2];
    top->tmr_ctx_req_qpn = pending[2].qpn;
    top->tmr_ctx_req_op = pending[2].op;
    top->tmr_ctx_req_tag = pending[2].tag;
    put_arg(top->tmr_ctx_req_arg, pending[2].arg);
    top->sq_ctx_req_valid = busy[3];
    top->sq_ctx_req_qpn = pending[3].qpn;
    top->sq_ctx_req_op = pending[3].op;
    top->sq_ctx_req_tag = pending[3].tag;
    put_arg(top->sq_ctx_req_arg, pending[3].arg);
    top->host_ctx_req_valid = busy[4];
    top->host_ctx_req_qpn = pending[4].qpn;
    top->host_ctx_req_op = pending[4].op;
    put_arg(top->host_ctx_req_arg, pending[4].arg);
    top->obs_ctx_snap_valid = busy[5];
    top->obs_ctx_snap_qpn = pending[5].qpn;
    top->dma_ctx_err_valid = busy[6];
    top->dma_ctx_err_qpn = pending[6].qpn;
    top->dma_ctx_err_cause = pending[6].arg.get(0, 4);
    top->sq_ctx_err_valid = busy[7];
    top->sq_ctx_err_qpn = pending[7].qpn;
    top->sq_ctx_err_cause = pending[7].arg.get(0, 4);
    top->sq_ctx_err_syn = pending[7].arg.get(VDL_A_ERR_SYN_LSB, VDL_SYN_W);
    top->sq_ctx_err_psn = pending[7].arg.get(VDL_A_ERR_PSN_LSB, VDL_PSN_W);
    top->sq_ctx_err_resend = pending[7].arg.get(VDL_A_ERR_RESEND, 1);
    top->host_ctx_err_valid = busy[8];
    top->host_ctx_err_qpn = pending[8].qpn;
    top->host_ctx_err_cause = pending[8].arg.get(0, 4);
    top->tmr_now_ts = now;
    top->tmr_tick = (cycle % 16) == 0;
}

static Bits read_res(const VlWide<RES_WORDS>& w) {
    Bits b(RES_WORDS);
    for (int i = 0; i < RES_WORDS; i++) b.w[i] = w[i];
    return b;
}

void Bench::sample_outputs() {
    struct Port {
        bool valid;
        uint32_t qpn, op, ok, tag;
        const VlWide<RES_WORDS>* res;
    };
    Port ports[5] = {
        {bool(top->ctx_rxo_rsp_valid), top->ctx_rxo_rsp_qpn, top->ctx_rxo_rsp_op,
         top->ctx_rxo_rsp_ok, top->ctx_rxo_rsp_tag, &top->ctx_rxo_rsp_res},
        {bool(top->ctx_loss_rsp_valid), top->ctx_loss_rsp_qpn, top->ctx_loss_rsp_op,
         top->ctx_loss_rsp_ok, top->ctx_loss_rsp_tag, &top->ctx_loss_rsp_res},
        {bool(top->ctx_tmr_rsp_valid), top->ctx_tmr_rsp_qpn, top->ctx_tmr_rsp_op,
         top->ctx_tmr_rsp_ok, top->ctx_tmr_rsp_tag, &top->ctx_tmr_rsp_res},
        {bool(top->ctx_sq_rsp_valid), top->ctx_sq_rsp_qpn, top->ctx_sq_rsp_op, top->ctx_sq_rsp_ok,
         top->ctx_sq_rsp_tag, &top->ctx_sq_rsp_res},
        {bool(top->ctx_host_rsp_valid), 0, 0, 0, 0, &top->ctx_host_rsp_res},
    };
    static const char* names[5] = {"receive", "ACK", "timer", "transmit", "maintenance"};
    for (int c = 0; c < 5; c++) {
        if (!ports[c].valid) continue;
        checks++;
        if (expect_rsp[c].empty()) {
            fail("unexpected response", ports[c].qpn);
            continue;
        }
        Rsp e = expect_rsp[c].front();
        expect_rsp[c].pop_front();
        Bits got = read_res(*ports[c].res);
        seen_rsp[c] = true;
        seen_res[c] = got;
        char what[160];
        if (c < 4 && (e.qpn != ports[c].qpn || e.op != ports[c].op || e.tag != ports[c].tag)) {
            snprintf(what, sizeof(what), "%s response order (op %u tag %u, expected op %u tag %u)",
                     names[c], ports[c].op, ports[c].tag, e.op, e.tag);
            fail(what, e.qpn);
        } else if ((c < 4 && e.ok != ports[c].ok) || !(got == e.res)) {
            snprintf(what, sizeof(what), "%s op %u ok %u/%u res", names[c], e.op, ports[c].ok, e.ok);
            fail(what, e.qpn);
            if (errors < 8) {
                for (int i = RES_WORDS - 1; i >= 0; i--) printf(" %08x", got.w[i]);
                printf(" got\n");
                for (int i = RES_WORDS - 1; i >= 0; i--) printf(" %08x", e.res.w[i]);
                printf(" expected\n");
            }
        }
    }

    if (top->ctx_obs_snap_done) {
        checks++;
        if (expect_snap.empty()) {
            fail("unexpected snapshot", 0);
        } else {
            Bits got(SNAP_WORDS);
            for (int i = 0; i < SNAP_WORDS; i++) got.w[i] = top->ctx_obs_snap_data[i];
            Bits want = expect_snap.front();
            expect_snap.pop_front();
            if (!(got == want)) {
                fail("snapshot data", got.get(0, 0));
                if (errors < 8) {
                    for (int i = 0; i < SNAP_WORDS; i++)
                        if (got.w[i] != want.w[i])
                            printf("  word %d (bits %d..) got %08x expected %08x\n", i, 32 * i,
                                   got.w[i], want.w[i]);
                }
            }
        }
    }

    if (top->ctx_upd_valid) {
        checks++;
        if (expect_upd.empty()) {
            fail("unexpected update", top->ctx_upd_qpn);
        } else {
            Upd u = expect_upd.front();
            expect_upd.pop_front();
            bool same = u.qpn == top->ctx_upd_qpn && u.state == top->ctx_upd_state &&
                        u.cls == top->ctx_upd_class && u.window_open == top->ctx_upd_window_open &&
                        u.retx_pending == top->ctx_upd_retx_pending && u.una == top->ctx_upd_una &&
                        u.next_psn == top->ctx_upd_next_psn && u.epsn == top->ctx_upd_epsn &&
                        u.to_error == top->ctx_upd_to_error &&
                        (!u.to_error || u.cause == top->ctx_upd_err_cause);
            if (!same) fail("update broadcast", u.qpn);
        }
    }

    if (top->ctx_loss_ackq_valid) {
        checks++;
        if (expect_ackq.empty()) {
            fail("unexpected ACK queue request", top->ctx_loss_ackq_qpn);
        } else {
            if (expect_ackq.front() != top->ctx_loss_ackq_qpn) fail("ACK queue request", expect_ackq.front());
            expect_ackq.pop_front();
        }
    }

    if (top->ctx_obs_evt_valid) {
        checks++;
        if (expect_evt.empty()) {
            fail("unexpected pool event", top->ctx_obs_evt_qpn);
        } else {
            Evt v = expect_evt.front();
            expect_evt.pop_front();
            if (v.qpn != top->ctx_obs_evt_qpn || v.count != top->ctx_obs_evt_bytes ||
                top->ctx_obs_evt_id != VDL_EVT_POOL_HIGH)
                fail("pool event", v.qpn);
        }
    }
}

void Bench::accept_requests() {
    bool ready[9] = {bool(top->ctx_rxo_req_ready),  bool(top->ctx_loss_req_ready),
                     bool(top->ctx_tmr_req_ready),  bool(top->ctx_sq_req_ready),
                     bool(top->ctx_host_req_ready), bool(top->ctx_obs_snap_ready),
                     bool(top->ctx_dma_err_ready),  bool(top->ctx_sq_err_ready),
                     bool(top->ctx_host_err_ready)};
    for (int c = 0; c < 9; c++) {
        if (!(ready[c] && busy[c])) continue;
        busy[c] = false;
        const Op& o = pending[c];
        Rsp r;
        Upd u;
        bool upd = false;
        size_t evts_before = expect_evt.size();
        if (model->have_prev && model->prev_qpn == o.qpn && model->prev_read_data == cycle + 1)
            same_qp_back_to_back++;
        model->apply(o, now, cycle, r, upd, u, expect_evt);
        allocs += expect_evt.size() - evts_before;
        op_count[o.op][r.ok ? 1 : 0]++;
        if (o.op == VDL_OP_RX_REQ) {
            rx_class[r.res.get(VDL_R_RX_CLASS_LSB, VDL_RXC_W)]++;
            if (!r.ok) rx_drop[r.res.get(VDL_R_RX_DROP_LSB, VDL_DROP_W)]++;
        }
        if (o.op == VDL_OP_ACK_BUILD && r.res.get(VDL_R_AB_KIND_LSB, VDL_ACKK_W) == VDL_ACKK_NAK &&
            r.res.get(VDL_R_AB_SYN_LSB, VDL_SYN_W) == VDL_SYN_SEQ_ERR)
            sequence_naks++;
        if (c < 5) expect_rsp[c].push_back(r);
        if (c == 5) expect_snap.push_back(model->snapshot(o.qpn));
        if (upd) expect_upd.push_back(u);
        if (o.op == VDL_OP_MT_ERROR && model->error_nak) error_naks++;
        if (o.op == VDL_OP_MT_ERROR && model->stale_error) stale_errors++;
        if (o.op == VDL_OP_MT_ERROR && model->covered_error) covered_errors++;
        if (o.op == VDL_OP_MT_ERROR && model->queue_nak) {
            expect_ackq.push_back(o.qpn);
            error_nak_pushes++;
        }
    }
}

void Bench::tick() {
    top->tmr_now_ts = now;
    top->clk = 0;
    top->eval();
    sample_outputs();
    accept_requests();
    top->mpt_ctx_drain_busy = busy_qpn >= 0 && top->ctx_mpt_drain_qpn == uint32_t(busy_qpn);
    busy_checks += top->mpt_ctx_drain_busy;
    top->clk = 1;
    top->eval();
    context->timeInc(1);
    cycle++;
    now += 1;
}

// One op through its port, waiting for its response. The model checks it as in the random
// cases, and the response comes back for the case's own checks.
Bits Bench::issue(Op o) {
    o.tag = tag_next[o.client]++ & 0xFF;
    pending[o.client] = o;
    busy[o.client] = true;
    seen_rsp[o.client] = false;
    for (int n = 0; n < 6000 && (busy[o.client] || !seen_rsp[o.client]); n++) {
        drive_requests();
        tick();
    }
    if (busy[o.client] || !seen_rsp[o.client]) {
        fail("scripted op got no response", o.qpn);
        return Bits(RES_WORDS);
    }
    return seen_res[o.client];
}

// Bitmap rounds across quiet times of more than 2^31 cycles. The timestamp input is stepped
// ahead between the phases, as the time base would count through a long quiet time. Each phase
// ends with a new hole whose ACK must mark it at once rather than leave it to the RTO.
void Bench::quiet_wrap() {
    const uint32_t qpn = 5;
    const uint32_t long_gap = 0x80000000u + 5000;
    uint32_t psn = 100;

    auto check = [&](bool good, const char* what) {
        checks++;
        if (!good) fail(what, qpn);
    };
    auto host = [&](uint32_t mask, uint32_t target) {
        Op o = modify(qpn, mask, target);
        o.arg.set(VDL_A_MQ_LOSS_MODE_LSB, 2, VDL_LOSS_BITMAP);
        o.arg.set(VDL_A_MQ_SEND_PSN_LSB, 24, psn);
        Bits res = issue(o);
        check(res.get(VDL_R_MQ_STATUS_LSB, 4) == VDL_CST_OK, "modify QP refused");
    };
    auto plain = [&](int client, uint32_t op) {
        Op o;
        o.client = client;
        o.qpn = qpn;
        o.op = op;
        return o;
    };
    auto bring_up = [&]() {
        uint32_t setup = (1 << VDL_MQ_STATE) | (1 << VDL_MQ_BASIC) | (1 << VDL_MQ_LOSS) |
                         (1 << VDL_MQ_ACK) | (1 << VDL_MQ_PSN);
        host(setup, VDL_QPS_INIT);
        host(1 << VDL_MQ_STATE, VDL_QPS_RTR);
        host(1 << VDL_MQ_STATE, VDL_QPS_RTS);
    };
    // Four new packets from psn, returning the timestamp of the last
    auto send_four = [&]() {
        uint32_t ts = 0;
        for (int i = 0; i < 4; i++) {
            Op o = plain(3, VDL_OP_TX_NEW);
            o.arg.set(VDL_A_NEW_COUNT_LSB, VDL_A_NEW_COUNT_W, 1);
            o.arg.set(VDL_A_NEW_MSG_START, 1, 1);
            Bits res = issue(o);
            ts = res.get(VDL_R_NEW_TS_LSB, VDL_TS_W);
        }
        return ts;
    };
    auto ack = [&](uint32_t cumulative, u128 sack, uint32_t echo) {
        Op o = plain(1, VDL_OP_ACK_ACK);
        o.arg.set(VDL_A_ACK_PSN_LSB, 24, cumulative);
        o.arg.set(VDL_A_ACK_ECHO_TS_LSB, VDL_TS_W, echo);
        o.arg.set128(VDL_A_ACK_SACK_LSB, sack);
        return issue(o);
    };
    // The first of four is ACKed and the last SACKed, which leaves two holes
    auto lose_two = [&](const char* what) {
        uint32_t ts = send_four();
        Bits res = ack(psn_add(psn, 1), one_at(1), ts);
        check(res.get(VDL_R_ACK_RETX_SET, 1) == 1 && res.get(VDL_R_ACK_RETX_COUNT_LSB, 8) == 2, what);
    };
    auto resend = [&]() {
        Bits res = issue(plain(3, VDL_OP_TX_RETX));
        uint32_t resent = res.get(VDL_R_RETX_PSN_LSB, 24);
        Op o = plain(3, VDL_OP_TX_VALIDATE);
        o.arg.set(VDL_A_VAL_PSN_LSB, 24, resent);
        issue(o);
        return uint32_t(res.get(VDL_R_RETX_TS_LSB, VDL_TS_W));
    };

    // Hole and resends, then all acknowledged by an ACK that closes the round
    now = 1000;
    bring_up();
    lose_two("first hole not marked");
    uint32_t round_ts = resend();
    resend();
    Bits res = ack(psn_add(psn, 1), one_at(1), round_ts - 1);
    check(res.get(VDL_R_ACK_RETX_COUNT_LSB, 8) == 0, "ACK older than the round marked a hole");
    res = ack(psn_add(psn, 4), 0, now);
    check(res.get(VDL_R_ACK_ALL_ACKED, 1) == 1, "resends not acknowledged");
    psn = psn_add(psn, 4);

    // Quiet time after a closed round
    now += long_gap;
    lose_two("hole after a quiet time not marked");
    psn = psn_add(psn, 4);
    res = ack(psn, 0, now);

    // A resend that an ACK of older packets made needless, then a quiet time
    uint32_t ts = send_four();
    Bits first = ack(psn_add(psn, 1), one_at(1), ts);
    check(first.get(VDL_R_ACK_RETX_COUNT_LSB, 8) == 2, "hole before the needless resend not marked");
    issue(plain(3, VDL_OP_TX_RETX));
    res = ack(psn_add(psn, 4), 0, ts);
    check(res.get(VDL_R_ACK_ALL_ACKED, 1) == 1, "needless resend not acknowledged");
    psn = psn_add(psn, 4);
    now += long_gap;
    lose_two("hole after a round left open and a quiet time not marked");
    psn = psn_add(psn, 4);
    ack(psn, 0, now);

    // The same QP set up again more than 2^31 cycles after reset
    host(1 << VDL_MQ_STATE, VDL_QPS_ERROR);
    issue(plain(4, VDL_OP_MT_DRAINED));
    host(1 << VDL_MQ_STATE, VDL_QPS_RESET);
    now = 0x80000000u + 3000;
    psn = 500;
    bring_up();
    lose_two("hole of a QP set up late not marked");
}

// Drain reports of two QPs in ERROR while vdl_mpt still has a page-list read of the first one
// out. The first QP must stay undrained, and RESET refused, until the read is back, and the
// second QP, reported later, must not wait behind it.
void Bench::drain_busy() {
    const uint32_t first = 5, second = 6;

    auto check = [&](bool good, const char* what, uint32_t qpn) {
        checks++;
        if (!good) fail(what, qpn);
    };
    auto host = [&](uint32_t qpn, uint32_t mask, uint32_t target) {
        return issue(modify(qpn, mask, target)).get(VDL_R_MQ_STATUS_LSB, 4);
    };
    auto query = [&](uint32_t qpn) {
        Op o;
        o.client = 4;
        o.qpn = qpn;
        o.op = VDL_OP_MT_QUERY;
        return issue(o);
    };
    auto report = [&](uint32_t qpn) {
        top->sq_ctx_drained_valid = 1;
        top->sq_ctx_drained_qpn = qpn;
        top->rxo_ctx_drained_valid = 1;
        top->rxo_ctx_drained_qpn = qpn;
        drive_requests();
        tick();
        top->sq_ctx_drained_valid = 0;
        top->rxo_ctx_drained_valid = 0;
    };
    auto wait = [&](int cycles) {
        for (int n = 0; n < cycles; n++) {
            drive_requests();
            tick();
        }
    };

    uint32_t setup = (1 << VDL_MQ_STATE) | (1 << VDL_MQ_BASIC) | (1 << VDL_MQ_LOSS) |
                     (1 << VDL_MQ_ACK) | (1 << VDL_MQ_PSN);
    for (uint32_t qpn : {first, second}) {
        check(host(qpn, setup, VDL_QPS_INIT) == VDL_CST_OK, "set up refused", qpn);
        check(host(qpn, 1 << VDL_MQ_STATE, VDL_QPS_RTR) == VDL_CST_OK, "RTR refused", qpn);
        check(host(qpn, 1 << VDL_MQ_STATE, VDL_QPS_RTS) == VDL_CST_OK, "RTS refused", qpn);
        check(host(qpn, 1 << VDL_MQ_STATE, VDL_QPS_ERROR) == VDL_CST_OK, "ERROR refused", qpn);
    }

    // Both sides report the first QP while its read is out, then the second QP
    busy_qpn = first;
    report(first);
    wait(40);
    report(second);
    wait(40);
    model->entry[second].drained = 1;
    check(query(second).get(VDL_R_MQ_DRAINED, 1) == 1, "QP reported later waited behind a busy one",
          second);
    check(query(first).get(VDL_R_MQ_DRAINED, 1) == 0, "drained with a page-list read out", first);
    check(host(first, 1 << VDL_MQ_STATE, VDL_QPS_RESET) == VDL_CST_NOT_DRAINED,
          "RESET taken with a page-list read out", first);
    check(busy_checks > 4, "busy QP not asked about again", first);

    // The read returns
    busy_qpn = -1;
    wait(20);
    model->entry[first].drained = 1;
    check(query(first).get(VDL_R_MQ_DRAINED, 1) == 1, "not drained once the read was back", first);
    check(host(first, 1 << VDL_MQ_STATE, VDL_QPS_RESET) == VDL_CST_OK, "RESET refused", first);
    check(host(second, 1 << VDL_MQ_STATE, VDL_QPS_RESET) == VDL_CST_OK, "RESET refused", second);
}

// SEND and WRITE-with-immediate messages whose last packet arrives ahead of EPSN count once
// EPSN passes them. The PSNs start just below 2^24, so the window wraps and crosses a block.
void Bench::msn_ahead() {
    const uint32_t qpn = 5;
    const uint32_t first = PSN_MASK - 1;

    auto check = [&](bool good, const char* what) {
        checks++;
        if (!good) fail(what, qpn);
    };
    auto host = [&](uint32_t mask, uint32_t target) {
        Op o = modify(qpn, mask, target);
        o.arg.set(VDL_A_MQ_POOL_CAP_LSB, 2, 2);
        o.arg.set(VDL_A_MQ_RECV_PSN_LSB, 24, first);
        check(issue(o).get(VDL_R_MQ_STATUS_LSB, 4) == VDL_CST_OK, "modify QP refused");
    };
    // One packet, ending a message or not
    auto packet = [&](uint32_t offset, bool end) {
        Op o;
        o.client = 0;
        o.qpn = qpn;
        o.op = VDL_OP_RX_REQ;
        o.arg.set(VDL_A_RX_PSN_LSB, 24, psn_add(first, offset));
        o.arg.set(VDL_A_RX_TS_LSB, 32, now);
        o.arg.set(VDL_A_RX_COUNT_LSB, 5, 1);
        o.arg.set(VDL_A_RX_MSG_END, 1, 1);
        o.arg.set(VDL_A_RX_SR_END, 1, end);
        o.arg.set(VDL_A_RX_CHECK_OK, 1, 1);
        check(issue(o).get(VDL_R_RX_ACCEPT, 1) == 1, "packet not accepted");
    };
    auto acked_msn = [&]() {
        Op o;
        o.client = 1;
        o.qpn = qpn;
        o.op = VDL_OP_ACK_BUILD;
        return uint32_t(issue(o).get(VDL_R_AB_MSN_LSB, 24));
    };

    uint32_t setup = (1 << VDL_MQ_STATE) | (1 << VDL_MQ_BASIC) | (1 << VDL_MQ_LOSS) |
                     (1 << VDL_MQ_ACK) | (1 << VDL_MQ_PSN);
    host(setup, VDL_QPS_INIT);
    host(1 << VDL_MQ_STATE, VDL_QPS_RTR);
    host(1 << VDL_MQ_STATE, VDL_QPS_RTS);

    // A WRITE is lost and the SEND behind it arrives ahead, then the WRITE is resent
    packet(1, true);
    packet(0, false);
    check(acked_msn() == 1, "SEND that arrived ahead not counted");
    packet(2, true);
    check(acked_msn() == 2, "count behind after a SEND in order");

    // Three messages, two of them ahead and across the 2^24 wrap, passed at once
    packet(4, true);
    packet(5, false);
    packet(6, true);
    packet(3, true);
    check(acked_msn() == 5, "messages passed together not all counted");
}

// Error reports of every port for a QP in RESET, as they arrive after a move to RESET from the
// connection the QP has left. None may move the QP, and it is set up at once afterwards. The
// same report in INIT still moves it to ERROR. Two rounds: from the init sweep, and after a
// connection that ended in ERROR and RESET.
void Bench::reset_reports() {
    const uint32_t qpn = 5;

    auto check = [&](bool good, const char* what) {
        checks++;
        if (!good) fail(what, qpn);
    };
    auto host = [&](uint32_t mask, uint32_t target) {
        return issue(modify(qpn, mask, target)).get(VDL_R_MQ_STATUS_LSB, 4);
    };
    auto plain = [&](uint32_t op) {
        Op o;
        o.client = 4;
        o.qpn = qpn;
        o.op = op;
        return issue(o);
    };
    // Reports on several ports at once, waiting until every one is taken
    auto report = [&](std::initializer_list<int> clients, uint32_t syn) {
        for (int client : clients) {
            Op o;
            o.client = client;
            o.qpn = qpn;
            o.op = VDL_OP_MT_ERROR;
            o.arg.set(VDL_A_ERR_CAUSE_LSB, 4, VDL_ST_LOCAL_PROTECTION);
            if (syn != VDL_SYN_NONE) {
                o.arg.set(VDL_A_ERR_SYN_LSB, VDL_SYN_W, syn);
                o.arg.set(VDL_A_ERR_PSN_LSB, VDL_PSN_W, 77);
            }
            o.tag = tag_next[client]++ & 0xFF;
            pending[client] = o;
            busy[client] = true;
        }
        for (int n = 0; n < 6000 && (busy[6] || busy[7] || busy[8]); n++) {
            drive_requests();
            tick();
        }
        check(!busy[6] && !busy[7] && !busy[8], "error report never taken");
        for (int n = 0; n < 12; n++) {
            drive_requests();
            tick();
        }
    };

    uint32_t setup = (1 << VDL_MQ_STATE) | (1 << VDL_MQ_BASIC) | (1 << VDL_MQ_LOSS) |
                     (1 << VDL_MQ_ACK) | (1 << VDL_MQ_PSN);
    for (int round = 0; round < 2; round++) {
        report({6, 7, 8}, VDL_SYN_NONE);
        report({7}, VDL_SYN_REMOTE_ACCESS);
        Bits res = plain(VDL_OP_MT_QUERY);
        check(res.get(VDL_R_MQ_STATE_LSB, 3) == VDL_QPS_RESET, "report moved a QP in RESET");
        check(res.get(VDL_R_MQ_CAUSE_LSB, 4) == VDL_ST_OK, "report recorded for a QP in RESET");
        check(host(setup, VDL_QPS_INIT) == VDL_CST_OK, "set-up after reports in RESET refused");

        report({7}, VDL_SYN_NONE);
        res = plain(VDL_OP_MT_QUERY);
        check(res.get(VDL_R_MQ_STATE_LSB, 3) == VDL_QPS_ERROR &&
                  res.get(VDL_R_MQ_CAUSE_LSB, 4) == VDL_ST_LOCAL_PROTECTION,
              "report in INIT did not move the QP to ERROR");
        check(plain(VDL_OP_MT_DRAINED).get(VDL_R_MQ_DRAINED, 1) == 1, "drained refused");
        check(host(1 << VDL_MQ_STATE, VDL_QPS_RESET) == VDL_CST_OK, "RESET refused once drained");
    }
}

int Bench::run() {
    model->reset();
    config_pool();
    drive_config();
    now = chance(50) ? 0xFFFFFFFF - 3000 : rnd(1u << 31);

    // Reset, then traffic with resets at random points
    int reset_at[8];
    for (int i = 0; i < cfg.resets; i++) reset_at[i] = 2000 + rnd(cfg.cycles - 4000);

    top->rst_n = 0;
    drive_requests();
    for (int i = 0; i < 5; i++) tick();
    top->rst_n = 1;

    if (cfg.quiet_wrap) {
        scripted = true;
        quiet_wrap();
    }
    if (cfg.drain_busy) {
        scripted = true;
        drain_busy();
    }
    if (cfg.msn_ahead) {
        scripted = true;
        msn_ahead();
    }
    if (cfg.reset_reports) {
        scripted = true;
        reset_reports();
    }

    for (int n = 0; n < cfg.cycles; n++) {
        bool do_reset = false;
        for (int i = 0; i < cfg.resets; i++) do_reset |= reset_at[i] == n;
        if (do_reset) {
            top->rst_n = 0;
            clear_traffic();
            model->reset();
            config_pool();
            drive_config();
            drive_requests();
            for (int i = 0; i < 3; i++) tick();
            top->rst_n = 1;
        }
        drive_requests();
        tick();
    }

    // Drain, then snapshot every QP under test
    for (int n = 0; n < 200; n++) {
        for (int c = 0; c < 9; c++)
            if (!busy[c]) pending[c] = Op();
        top->rxo_ctx_req_valid = busy[0];
        top->loss_ctx_req_valid = busy[1];
        top->tmr_ctx_req_valid = busy[2];
        top->sq_ctx_req_valid = busy[3];
        top->host_ctx_req_valid = busy[4];
        top->obs_ctx_snap_valid = busy[5];
        top->dma_ctx_err_valid = busy[6];
        top->sq_ctx_err_valid = busy[7];
        top->host_ctx_err_valid = busy[8];
        tick();
    }
    for (uint32_t qpn : qpns) {
        pending[5] = Op();
        pending[5].client = 5;
        pending[5].qpn = qpn;
        pending[5].op = VDL_OP_MT_QUERY;
        busy[5] = true;
        top->obs_ctx_snap_valid = 1;
        top->obs_ctx_snap_qpn = qpn;
        while (busy[5]) tick();
        top->obs_ctx_snap_valid = 0;
        for (int n = 0; n < 8; n++) tick();
    }
    for (int c = 0; c < 6; c++)
        if (!expect_rsp[c].empty()) fail("response missing", 0);
    if (!expect_snap.empty()) fail("snapshot missing", 0);
    if (!expect_upd.empty()) fail("update missing", 0);
    if (!expect_evt.empty()) fail("pool event missing", 0);
    if (!expect_ackq.empty()) fail("ACK queue request missing", 0);
    top->final();

    if (cfg.quiet_wrap || cfg.drain_busy || cfg.msn_ahead || cfg.reset_reports) {
        printf("%-24s %s (%d checks, %d mismatches)\n", cfg.name.c_str(), errors ? "FAIL" : "pass",
               checks, errors);
        return errors;
    }

    // Every op must have run both ways, and the pool and hazard cases must have come up.
    static const char* op_names[16] = {"TX_NEW", "TX_RETX", "TX_VALIDATE", "TX_RDRESP",
                                       "RX_REQ", "ACK_ACK", "ACK_NAK", "ACK_RDRESP",
                                       "ACK_BUILD", "TMR_RTO", "TMR_RNR", "TMR_ACK",
                                       "MT_MODIFY", "MT_QUERY", "MT_ERROR", "MT_DRAINED"};
    char what[80];
    for (int op = 0; op < 16; op++) {
        if (op == VDL_OP_MT_QUERY || op == VDL_OP_MT_ERROR) continue;
        if (op_count[op][0] < 5 || op_count[op][1] < 5) {
            snprintf(what, sizeof(what), "coverage: %s refused %d, done %d", op_names[op],
                     op_count[op][0], op_count[op][1]);
            fail(what, 0);
        }
    }
    for (int c = 0; c < 4; c++)
        if (rx_class[c] < 20) fail("coverage: receive class", c);
    if (allocs < 10) fail("coverage: block allocations", 0);
    if (model->handovers < 5) fail("coverage: block passed between QPs", model->handovers);
    if (same_qp_back_to_back < 100) fail("coverage: same QP back to back", 0);
    if (rx_drop[VDL_DROP_DUPLICATE] < 10 || rx_drop[VDL_DROP_OUTSIDE] < 10 ||
        rx_drop[VDL_DROP_QP_STATE] < 10)
        fail("coverage: receive drops", 0);
    if (cfg.tight_pool && rx_drop[VDL_DROP_POOL] < 10) fail("coverage: pool drops", 0);
    if (cfg.tight_pool && sequence_naks < 10) fail("coverage: sequence NAKs built", sequence_naks);
    if (cfg.errors_per_10k >= 8 && (error_naks < 5 || error_nak_pushes < 1))
        fail("coverage: NAKs of error reports", error_naks);
    if (cfg.errors_per_10k >= 8 && stale_errors < 1)
        fail("coverage: error reports of a QP out of RTR and RTS", stale_errors);
    if (cfg.errors_per_10k >= 8 && covered_errors < 1)
        fail("coverage: resend failures dropped as covered by UNA", covered_errors);
    if (model->closed_round_acks < 5 || model->open_round_acks < 5)
        fail("coverage: bitmap ACKs older than the round time, with and without a round open",
             model->closed_round_acks);
    if (getenv("CTX_TB_VERBOSE")) {
        for (int op = 0; op < 16; op++)
            printf("  %-12s refused %6d done %6d\n", op_names[op], op_count[op][0], op_count[op][1]);
        printf("  rx classes %d %d %d %d, allocations %d (%d handed over), back to back %d, pool drops %d, sequence NAKs %d, error NAKs %d (%d queued)\n",
               rx_class[0], rx_class[1], rx_class[2], rx_class[3], allocs, model->handovers, same_qp_back_to_back,
               rx_drop[VDL_DROP_POOL], sequence_naks, error_naks, error_nak_pushes);
        printf("  bitmap ACKs older than the round time: %d with no round open, %d held back\n",
               model->closed_round_acks, model->open_round_acks);
    }
    printf("%-24s %s (%d checks, %d mismatches)\n", cfg.name.c_str(), errors ? "FAIL" : "pass",
           checks, errors);
    return errors;
}

int main(int argc, char** argv) {
    context.reset(new VerilatedContext);
    context->commandArgs(argc, argv);
    context->fatalOnError(false);

    std::vector<Case> cases = {
        {"random_1", 1, 40000, 0, false, 2},
        {"random_2", 2, 40000, 0, false, 2},
        {"random_3", 3, 40000, 0, false, 0},
        {"pool_exhaustion", 4, 40000, 0, true, 1},
        {"pool_exhaustion_2", 5, 40000, 0, true, 3},
        // Each reset costs a 4,096-cycle sweep, so these run longer for the same traffic
        {"reset_mid_traffic", 6, 52000, 3, false, 2},
        {"reset_tight_pool", 7, 52000, 2, true, 2},
        {"error_naks", 8, 40000, 0, false, 16},
        {"bitmap_quiet_wrap", 9, 0, 0, false, 0, true},
        {"drain_page_list_busy", 10, 0, 0, false, 0, false, true},
        {"msn_ahead_ends", 11, 0, 0, false, 0, false, false, true},
        {"reset_error_reports", 12, 0, 0, false, 0, false, false, false, true},
    };

    int passed = 0, failed = 0;
    for (const Case& c : cases) {
        if (getenv("CASE") && c.name != getenv("CASE")) continue;
        context.reset(new VerilatedContext);
        context->fatalOnError(false);
        Bench bench(c);
        int errs = bench.run();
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
