// Port transaction-level model

#include <stdint.h>
#include <stdarg.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>
#include <zlib.h>

#include "bd_rs.h"
#include "svdpi.h"

#ifdef __cplusplus
extern "C" {
#endif

#define LANES 8
#define LANE_W 125
#define CW_LANE_BITS 680
#define HIST 4096
#define CW_RING 256
#define MASK_FIRST 96
#define LINE_MASK 0x2D5
#define MK_FIXED 0xA5F03C96E14B7D28ull
#define MK_FIXED2 0x5A0FC369u
#define SCR_SEED 0x2AA55550F0F33CCull
#define SCR_MASK ((1ull << 58) - 1)
#define FRAME_MAX 9216
#define MAX_FRAMES 65536
#define MAX_REPORTS 20
#define SEQ_MOD 4096
#define SEQ_HALF 2048
#define PULSES 4096
#define NACK_EVENTS 1024
#define CLASSES 8
#define STAT_BINS 14

enum { T_INVALID, T_IDLE, T_START, T_ERROR, T_ABORT, T_MSG, T_FAULT, T_SLOT, T_TERM0 };
enum { END_TERM, END_ERROR, END_ABORT, END_CUT };
enum { ST_OK, ST_FCS, ST_LENGTH, ST_POISON, ST_RETRY, ST_ERROR };
enum { DMG_RANDOM, DMG_BURST, DMG_PARITY, DMG_LANE, DMG_VALID, DMG_FIRST_BEAT, DMG_MSG_WORD };
enum { ACT_ACCEPT, ACT_DUP, ACT_FUTURE, ACT_UNKNOWN, ACT_PLAIN, ACT_DOWN };
enum { MSG_ACK_CREDIT = 1, MSG_NACK, MSG_INIT, MSG_INIT_ACK };
enum { FATE_NONE, FATE_LOST, FATE_POISON };

#define TIME_INCR 0x25A5Aull

struct codeword {
    int64_t index;
    uint16_t err[BD_RS_N];
    int errors;
    int uncorrectable;
    int64_t lane_time;
    int last_frame;
    int last_byte;
    int last_symbol;
    int crafted[4];
    int ncrafted;
    int consumed;
    int marker;
    int term_frame;
    int head_frame;
    int spoiled;
};

struct line_frame {
    unsigned char *bytes;
    int64_t start_symbol;
    int len;
    int cls;
    int end;
    int damaged;
    int damage_bytes;
    unsigned char *rx_bytes;
    int first_cw;
    int64_t first_call;
    int64_t header_call;
    int header_lane;
    int garbled;
    int delivered;
    int64_t cut_cw;
    int seq;
    int replay;
    int action;
    int64_t client;
    int fresh;
    int64_t start_fs;
    int64_t start_beat;
    int64_t end_beat;
    int64_t first_byte_beat;
    int fate;
    int fault_cut;
};

struct client_frame {
    unsigned char *bytes;
    int len;
    int cls;
    int err;
    int64_t time;
    int64_t header_call;
};

// One loss event as seen on the return line
struct nack_event {
    int event;
    int seq;
    int64_t first_fs;
    int64_t clean_fs;
    int first_hit;
    int want_replay;
    int resolved;
};

struct latency_group {
    int count;
    int min;
    int max;
    int min_errors;
    int max_errors;
};

struct link {
    // TX lane history
    int64_t calls;
    uint32_t hist[HIST][LANES][4];
    int64_t call_time[HIST];
    int64_t tx_period;
    int64_t rx_period;
    int delay_bits[LANES];

    // Codeword tracking
    int synced;
    uint64_t search[LANES];
    int64_t base;
    int64_t lane_base[LANES];
    int64_t found[LANES];
    int64_t next_cw;
    struct codeword cws[CW_RING];
    int64_t made_cw;

    // Damage settings
    int dmg_mode;
    int dmg_min;
    int dmg_max;
    int dmg_every;
    int dmg_lane;
    int bypass;
    int garble;
    int garble_next;
    int stuck_left;
    int64_t dmg_count;
    int once_left;
    int once_mode;
    int once_min;
    int once_max;
    int64_t empty_frames;
    int64_t init_words;

    // Line parse
    int scr_valid;
    uint64_t scr;
    int in_frame;
    unsigned char frame_buf[FRAME_MAX + 64];
    unsigned char frame_rx_buf[FRAME_MAX + 64];
    int frame_flipped;
    int frame_garbled;
    int64_t frame_header_call;
    int frame_header_lane;
    int frame_len;
    int frame_cls;
    int frame_damaged;
    int frame_damage_bytes;
    int rx_early;
    int frame_first_cw;
    int64_t frame_start_symbol;
    int64_t frame_cut_cw;
    int64_t frame_first_call;
    struct line_frame *frames;
    int nframes;

    // Client TX side
    struct client_frame *client;
    int nclient;
    int client_checked;
    unsigned char tx_buf[FRAME_MAX + 64];
    int tx_len;
    int tx_cls;
    int tx_err;
    int tx_discard;
    int64_t tx_time;

    // Client RX side
    unsigned char rx_buf[FRAME_MAX + 64];
    int64_t rx_seg_time[FRAME_MAX / 16 + 8];
    char rx_seg_busy[FRAME_MAX / 16 + 8];
    int64_t bus_now;
    int bus_sops;
    int bus_eops;
    int bus_segs;
    int bus_busy;
    int rx_len;
    int rx_cls;
    int rx_active;
    int rx_ptr;
    int64_t rx_stamp;
    int rx_stamp_valid;
    FILE *pcap;

    // Results
    int tx_errors;
    int rx_errors;
    int rx_ok;
    int rx_bad_status;
    int rx_lost;
    int64_t cw_total;
    int64_t cw_corrected;
    int64_t cw_uncorr;
    int64_t sym_corrected;
    int64_t lane_sym[LANES];
    int64_t cw_miscorrect;
    struct latency_group lat_bucket[3];
    struct latency_group lat_group[25][BD_RS_K + 1][2][2];
    int lat_max;
    int lat_spread;
    int tx_lat_min;
    int tx_lat_max;
    int tx_lat_count;
    int reports;
    int64_t tx_inj_cw;
    int64_t tx_inj_sym;
    int tx_inj_max;
    int64_t tx_inj_at_max;
    int64_t fcs_frames;
    int64_t garbled_events;
    int64_t stamp_rx_count;
    int64_t stamp_rx_min[2];
    int64_t stamp_rx_max[2];
    int64_t *tx_stamps;
    char *tx_stamp_valid;

    // Retry view of this direction: the sender's line state and the receiver's expected number
    int retry;
    int frame_seq;
    int frame_replay;
    int frame_action;
    int frame_fresh;
    int64_t frame_client;
    int64_t frame_start_fs;
    int tx_next_new;
    int tx_session_new;
    int tx_epoch;
    int tx_epoch_valid;
    int64_t client_next;
    int64_t seq_client[SEQ_MOD];
    int session_search;
    int rx_expected;
    int rx_known;
    int rx_epoch;
    int rx_epoch_valid;
    int64_t rx_inits;
    int64_t tx_inits;
    int64_t init_acks;
    int64_t delivered_client;
    int64_t delivered_count;
    int session_jump;
    int64_t order_errors;
    int64_t skipped_at_drop;
    int64_t line_dup;
    int64_t line_future;
    int64_t line_replays;
    int64_t line_replays_damaged;
    int64_t line_aborts;
    int64_t rx_retry;
    int64_t window_errors;

    // Receiver's own retry switch: while it is off frames keep the MAC status, and once it is on again the receive
    // session stays down until the next INIT
    int rx_retry_off;
    int rx_session_down;
    int64_t rx_down_drops;

    // Loss events of this direction's data, from NACK words on the return line
    int nack_any;
    int nack_last;
    struct nack_event nacks[NACK_EVENTS];
    int64_t nack_count;
    int64_t nack_first_hit;
    int64_t pulses[PULSES];
    int64_t pulse_head;
    int64_t pulse_tail;
    int64_t pulse_total;
    int nack_lat_max;
    int64_t nack_lat_count;
    int replay_lat_max;
    int replay_lat_first_max;
    int64_t replay_lat_count;
    int64_t lost_updates;
    int64_t ack_seen;
    int ack_line;
    int64_t start_acks;
    int64_t client_skipped;
    int64_t client_cut;
    int64_t msg_kind[8];

    // Credit counts of this direction's receiver as seen on the return line
    int credit_line[CLASSES];
    int credit_valid[CLASSES];
    int64_t credit_updates[CLASSES];

    // Statistics that the registers must hold
    int64_t tx_stat[STAT_BINS];
    int64_t rx_stat[STAT_BINS];

    // Exact rate on the line between marker codewords
    int64_t line_words;
    int64_t markers_seen;
    int64_t rate_from_marker;
    int64_t rate_markers;
    int rate_state;
    int64_t rate_start_word;
    int64_t rate_end_word;
    int64_t rate_bytes;
    int64_t rate_frames;
    int rate_counting;
    int dic;
    int rate_dic_start;
    int rate_dic_end;
    int gap_expected;
    int64_t gap_idles;
    int64_t owed;
    int64_t rate_owed_start;
    int64_t rate_owed_end;
    int rate_debt_free;
    int64_t rate_edge_beat;
    int64_t rate_marker_owed_start;
    int64_t rate_marker_owed_end;

    // Deficit IDLE words kept in a row since the last debt grew, and the first beat whose IDLE words can pay the
    // debt of the last marker
    int64_t kept_idles;
    int64_t marker_pay_beat;
    int64_t rewinds;

    // Words inside frames that came from SLOT beats, over the run and inside the rate window
    int64_t slot_words;
    int64_t slot_msgs;
    int64_t slot_beats;
    int64_t slot_off_word1;
    int64_t slot_last_beat;

    // MSG words per beat of the line, and beats that carry three or more
    int64_t msg_beat;
    int msg_beat_words;
    int msg_beat_most;
    int64_t msg_beats_three;

    // Blocks that carry more than one MSG word
    int64_t msg_block;
    int64_t msg_blocks_shared;
    int64_t rate_slot_words;
    int64_t rate_slot_msgs;
    int64_t rate_slot_beats;
    int64_t rate_slot_last_beat;
    int64_t rate_slot_off_word1;
    int64_t rate_gap_extra;

    // Marker and slot debt as the line shows them, each held to 0 to 255, with the marker debt paid first. The
    // slot debt takes four words for each slot beat, and the gap words of the gap in progress that stand in the
    // slots of such a beat are kept apart from the words of the deficit idle count.
    int marker_debt;
    int slot_debt;
    int64_t debt_beat;
    int64_t gap_slot_words;
    int64_t gap_hidden_words;
    int64_t gap_open_beat;
    int gap_open_words;
    int64_t debt_open_beat;
    int debt_open_words;
    int64_t debt_open_missing;

    // Sequence wraps of new frames and of replays
    int64_t seq_wraps;
    int64_t replay_wraps;

    // Latency step of the last bypass switch, by codeword, and the marker codewords sent since
    int step_armed;
    int step_old_bypass;
    int64_t step_old_last;
    int64_t step_new_first;
    int step_old_max;
    int step_new_max;
    int64_t step_marker_found;
    int64_t lost_start_symbol;
    int64_t marker_ring[64];
    int64_t last_end_cw;
    int last_end_lat;
    int64_t step_wrong;

    // Bypass switch at a marker codeword: beats dropped going into bypass and the fate of the frames in them
    int64_t word_beat;
    int64_t frame_start_beat;
    int64_t frame_first_byte_beat;
    int frame_fate;
    int switch_requested;
    int restart_pending;
    int tx_reset_wait;
    int64_t restart_call;
    int frame_stale;
    int64_t stale_starts;
    int fault_run;

    // Frames cut by fault words, which take the receiver's link down with the frame open, and starts the retry
    // receiver sees between the fault words and the next INIT
    int line_down;
    int64_t fault_cut_frames;
    int64_t fault_cut_delivered;
    int64_t fault_cut_error;
    int64_t starts_while_down;
    int64_t switch_marker;
    int64_t switch_first_beat;
    int64_t switch_predicted_lost;
    int64_t switch_predicted_poison;
    int64_t switch_lost;
    int64_t switch_poisoned;
    int64_t switch_count;

    // Delivered frames by status
    int64_t rx_status_count[8];
    int last_start_seq;
    int64_t msg_sent;
    int64_t nack_msgs;
    int64_t last_nack_word;
    int last_nack_event;

    // Time stamps of every transmission, by tag and replay count
    int64_t (*tx_stamp_copy)[4];
    char (*tx_stamp_copy_valid)[4];
    int rx_stamp_replay;
    int64_t stamp_pairs;
    int64_t stamp_replay_errors;
    int64_t stamp_unpaired;
    int64_t stamp_pair_min;
    int64_t stamp_pair_max;
    int64_t stamp_replayed;

    // Credit gate decisions for the next client starts, and the frames dropped whole by them
    int gate_drop[16];
    int gate_head;
    int gate_tail;
    int64_t gate_drops;

    // Words that the channel cuts off never reach the partner
    int line_cut;

    // Marker lane numbers spoiled by the partner, and FAULT words written into codewords ahead of their bits
    int spoil_period;
    int spoil_lane;
    int64_t spoiled_markers;
    int lookahead;
    int fault_mode;
    int fault_left;
    int fault_every;
    int64_t fault_next;
    int64_t fault_words;
    int parse_limit;
};

static struct link links[2];
static void check_tx_time(int dir, int64_t index);
static void cut_word(struct link *lk, int dir, struct codeword *cw, const uint16_t *msg, int ctrl, int first_ctrl,
                     int bit, int block_bit);
static void cut_frame_end(struct link *lk, int dir, int end);
static void link_word(struct link *lk, int dir, struct codeword *cw, const uint16_t *msg, int ctrl, int first_ctrl,
                      int bit);
static void link_frame_end(struct link *lk, int dir, int end);
static uint64_t rng_state = 0x9E3779B97F4A7C15ull;

static uint32_t rng(void)
{
    rng_state ^= rng_state << 13;
    rng_state ^= rng_state >> 7;
    rng_state ^= rng_state << 17;
    return (uint32_t)(rng_state >> 11);
}

static void report(struct link *lk, int dir, const char *what)
{
    if (lk->reports++ < MAX_REPORTS)
        printf("model dir %d: %s\n", dir, what);
}

// Retry trace of one data direction, in core cycles of port A (BD_RETRY_TRACE=0 or 1)
static int trace_dir = -2;

static void trace(int dir, int64_t fs, const char *format, ...)
{
    if (trace_dir == -2)
        trace_dir = getenv("BD_RETRY_TRACE") ? atoi(getenv("BD_RETRY_TRACE")) : -1;
    if (dir != trace_dir || links[0].tx_period <= 0)
        return;
    va_list args;
    va_start(args, format);
    printf("trace %d @%lld: ", dir, (long long)(fs / links[0].tx_period));
    vprintf(format, args);
    printf("\n");
    va_end(args);
}

static void reset_link(struct link *lk)
{
    for (int i = 0; lk->frames && i < MAX_FRAMES; i++)
        free(lk->frames[i].bytes);
    for (int i = 0; lk->client && i < MAX_FRAMES; i++)
        free(lk->client[i].bytes);
    for (int i = 0; lk->frames && i < MAX_FRAMES; i++)
        free(lk->frames[i].rx_bytes);
    free(lk->frames);
    free(lk->client);
    free(lk->tx_stamps);
    free(lk->tx_stamp_valid);
    free(lk->tx_stamp_copy);
    free(lk->tx_stamp_copy_valid);
    if (lk->pcap)
        fclose(lk->pcap);
    memset(lk, 0, sizeof(*lk));
    lk->frames = (struct line_frame *)calloc(MAX_FRAMES, sizeof(struct line_frame));
    lk->client = (struct client_frame *)calloc(MAX_FRAMES, sizeof(struct client_frame));
    lk->tx_stamps = (int64_t *)calloc(MAX_FRAMES, sizeof(int64_t));
    lk->tx_stamp_valid = (char *)calloc(MAX_FRAMES, 1);
    lk->tx_stamp_copy = (int64_t(*)[4])calloc(MAX_FRAMES, sizeof(*lk->tx_stamp_copy));
    lk->tx_stamp_copy_valid = (char(*)[4])calloc(MAX_FRAMES, sizeof(*lk->tx_stamp_copy_valid));
    lk->dmg_every = 1;
    lk->delivered_client = -1;
    lk->nack_lat_max = -1;
    lk->replay_lat_max = -1;
    lk->replay_lat_first_max = -1;
    lk->rx_known = 1;
    lk->tx_lat_min = 1 << 30;
    for (int l = 0; l < LANES; l++)
        lk->found[l] = -1;
    for (int b = 0; b < 3; b++)
        lk->lat_bucket[b].min = 1 << 30;
    lk->slot_last_beat = -1;
    lk->msg_beat = -1;
    lk->msg_block = -1;
    lk->rate_slot_last_beat = -1;
    lk->debt_beat = -1;
    lk->gap_open_beat = -1;
    lk->debt_open_beat = -1;
    lk->last_end_cw = -1;
    lk->switch_marker = -1;
}

void bd_model_init(int seed)
{
    bd_rs_init();
    rng_state ^= (uint64_t)(unsigned)seed * 0x2545F4914F6CDD1Dull;
    for (int d = 0; d < 2; d++)
        reset_link(&links[d]);
}

void bd_model_clocks(int dir, long long tx_period, long long rx_period)
{
    links[dir].tx_period = tx_period;
    links[dir].rx_period = rx_period;
}

void bd_model_lane_delay(int dir, int lane, int bits)
{
    links[dir].delay_bits[lane] = bits + LANE_W * links[dir].lookahead;
}

// Hold the line back by whole calls, so that a codeword is judged before its first bit leaves the channel
void bd_model_lookahead(int dir, int calls)
{
    struct link *lk = &links[dir];
    for (int l = 0; l < LANES; l++)
        lk->delay_bits[l] += LANE_W * (calls - lk->lookahead);
    lk->lookahead = calls;
}

// Spoil the lane number of every marker codeword of a period, 0 to stop
void bd_model_spoil_markers(int dir, int period)
{
    links[dir].spoil_period = period;
}

// Write a FAULT word with the remote fault code into the next codewords that have room for one. Mode 1 adds it as
// a whole codeword and one symbol error in beat 0; mode 2 makes it from an IDLE or TERM 0 word by one symbol error.
void bd_model_fault_word(int dir, int mode, int count, int every)
{
    struct link *lk = &links[dir];
    lk->fault_mode = mode;
    lk->fault_left = count;
    lk->fault_every = every;
    lk->fault_next = 0;
}

void bd_model_damage(int dir, int mode, int min, int max, int every, int lane)
{
    struct link *lk = &links[dir];
    lk->dmg_mode = mode;
    lk->dmg_min = min;
    lk->dmg_max = max;
    lk->dmg_every = every > 0 ? every : 1;
    lk->dmg_lane = lane;
}

// Damage exactly the next few codewords, whatever the standing settings
void bd_model_damage_next(int dir, int mode, int min, int max, int codewords)
{
    struct link *lk = &links[dir];
    lk->once_mode = mode;
    lk->once_min = min;
    lk->once_max = max;
    lk->once_left = codewords;
}

void bd_model_stuck(int dir, int codewords)
{
    links[dir].stuck_left = codewords;
}

// The channel cuts the line off after the lanes, so no message on it reaches the partner
void bd_model_line_cut(int dir, int on)
{
    links[dir].line_cut = on;
}

// A bypass change also starts watching for its latency step
void bd_model_bypass(int dir, int on)
{
    struct link *lk = &links[dir];
    if (on != lk->bypass) {
        lk->step_armed = 1;
        lk->step_old_bypass = lk->bypass;
        lk->step_old_last = -1;
        lk->step_new_first = -1;
        lk->step_old_max = -1;
        lk->step_new_max = -1;
        lk->step_marker_found = -1;
        lk->step_wrong = 0;
        lk->switch_marker = -1;
        lk->switch_requested = 1;

        // The last frame end before the change shows the old mode, because a jumbo frame may not end before the switch
        if (lk->last_end_cw >= 0 && (lk->last_end_lat <= 24) == lk->bypass) {
            lk->step_old_last = lk->last_end_cw;
            lk->step_old_max = lk->last_end_lat;
        }
        printf("model dir %d: bypass %d requested, last frame end before it in codeword %lld at %d cycles\n", dir, on,
               (long long)lk->last_end_cw, lk->last_end_lat);
    }
    lk->bypass = on;
}

// Codeword index of the first marker codeword after the last old-mode sample, if it is no later than the first
// new-mode sample, else -1. The ring holds the last 64 marker codewords, far more than the samples trail them.
static int64_t step_marker(struct link *lk)
{
    int64_t found = -1;
    if (lk->step_old_last < 0 || lk->step_new_first < 0 || lk->step_old_last >= lk->step_new_first)
        return -1;
    for (int64_t i = lk->markers_seen > 64 ? lk->markers_seen - 64 : 0; i < lk->markers_seen; i++) {
        int64_t k = lk->marker_ring[i % 64];
        if (k > lk->step_old_last && (found < 0 || k < found))
            found = k;
    }
    return found >= 0 && found <= lk->step_new_first ? found : -1;
}

// Frames on the line or in flight while garbling is on may be lost or end with any bad status
void bd_model_garble(int dir, int on)
{
    struct link *lk = &links[dir];
    lk->garble = on;
    if (!on)
        return;
    for (int i = lk->rx_ptr; i < lk->nframes; i++)
        lk->frames[i % MAX_FRAMES].garbled = 1;
    lk->frame_garbled = 1;
}

static void finish_frame(struct link *lk, int dir, int end);

// The transmitter restarts: find the codeword boundary again and drop frames in its pipeline
static void tx_cut(struct link *lk, int dir)
{
    lk->restart_pending = 0;
    if (lk->in_frame)
        finish_frame(lk, dir, END_CUT);
    lk->synced = 0;
    for (int l = 0; l < LANES; l++) {
        lk->search[l] = 0;
        lk->found[l] = -1;
    }
    lk->scr_valid = 0;
    lk->client_checked = lk->nclient;
    lk->tx_discard = 1;
    lk->last_end_cw = -1;
    lk->step_armed = 0;
    lk->switch_marker = -1;
    if (lk->retry) {
        lk->tx_session_new = 1;
        lk->session_search = 1;
        lk->session_jump = 1;
        lk->tx_epoch_valid = 0;
        lk->rx_epoch_valid = 0;
        lk->rx_known = 0;
    }
}

// A core reset stops the TX stream, but its lanes can still finish the codeword in flight, so the model keeps
// parsing until the first codeword that is not one. The sender's replay buffer and session are gone at once, so a
// NACK that reaches it from now on owes no replay until its next INIT, and the partner's receiver forgets its epoch
// at the drop.
void bd_model_tx_restart(int dir)
{
    struct link *lk = &links[dir];
    lk->restart_pending = 1;
    lk->restart_call = lk->calls;
    lk->tx_reset_wait = lk->retry;
}

// Lane bit history
static int lane_bit(struct link *lk, int lane, int64_t pos)
{
    const uint32_t *w = lk->hist[(pos / LANE_W) % HIST][lane];
    int b = (int)(pos % LANE_W);
    return (w[b >> 5] >> (b & 31)) & 1;
}

static struct codeword *cw_slot(struct link *lk, int64_t k)
{
    return &lk->cws[k % CW_RING];
}

// Choose the symbol errors of one codeword
static void make_damage(struct link *lk, int64_t k)
{
    struct codeword *cw = cw_slot(lk, k);
    memset(cw, 0, sizeof(*cw));
    cw->index = k;
    cw->last_frame = -1;
    cw->term_frame = -1;
    cw->head_frame = -1;
    if (lk->stuck_left > 0) {
        lk->stuck_left--;
        cw->errors = -1;
        return;
    }

    // Flip bit 0 of the lane number on every lane and re-encode, so that the corrected marker is still wrong
    if (lk->spoil_period > 0 && lk->markers_seen > 0 &&
        (k - lk->marker_ring[(lk->markers_seen - 1) % 64]) % lk->spoil_period == 0) {
        uint16_t delta[BD_RS_K];
        memset(delta, 0, sizeof(delta));
        for (int lane = 0; lane < LANES; lane++)
            if (!lk->spoil_lane || lane == lk->spoil_lane - 1)
                delta[8 * (64 / 10) + lane] ^= (uint16_t)(1 << (64 % 10));
        bd_rs_encode(delta, cw->err);
        cw->spoiled = 1;
        lk->spoiled_markers++;
        return;
    }
    int once = lk->once_left > 0;
    int mode = once ? lk->once_mode : lk->dmg_mode;
    int min = once ? lk->once_min : lk->dmg_min;
    int max = once ? lk->once_max : lk->dmg_max;
    if (once) {
        lk->once_left--;
    } else if (max <= 0 || (lk->dmg_count++ % lk->dmg_every) != 0) {
        return;
    }
    int count = min + (int)(rng() % (unsigned)(max - min + 1));
    int placed = 0;
    if (mode == DMG_VALID) {
        // Add a codeword that flips message bits 84 bytes apart, so no syndrome shows it
        uint16_t delta[BD_RS_K];
        memset(delta, 0, sizeof(delta));
        int first = 1028 + (int)(rng() % (unsigned)(BD_RS_K * 10 - 1028 - 672 * 4));
        if (count > 4)
            count = 4;
        for (int i = 0; i < count; i++) {
            int bit = first + 672 * i;
            delta[bit / 10] ^= (uint16_t)(1 << (bit % 10));
            cw->crafted[i] = bit;
        }
        cw->ncrafted = count;
        bd_rs_encode(delta, cw->err);
        cw->errors = count;
        return;
    }
    if (mode == DMG_MSG_WORD) {
        // Hit word 1 of the first blocks, where message slots stand
        if (count > 20)
            count = 20;
        for (int j = 0; j < count; j++)
            cw->err[(1028 * (j / 4) + 257 * (j % 4) + 100) / 10] = (uint16_t)(1 + rng() % 1023);
        cw->errors = count;
        return;
    }
    int start = (int)(rng() % BD_RS_N);
    while (placed < count) {
        int s;
        switch (mode) {
        case DMG_BURST:
            s = (start + placed) % BD_RS_N;
            break;
        case DMG_PARITY:
            if (count > BD_RS_NSYM)
                count = BD_RS_NSYM;
            s = BD_RS_K + (int)(rng() % BD_RS_NSYM);
            break;
        case DMG_FIRST_BEAT:
            s = (int)(rng() % 103);
            break;
        case DMG_LANE:
            if (count > BD_RS_N / LANES)
                count = BD_RS_N / LANES;
            s = 8 * (int)(rng() % (BD_RS_N / LANES)) + lk->dmg_lane;
            break;
        default:
            s = (int)(rng() % BD_RS_N);
        }
        if (cw->err[s])
            continue;
        cw->err[s] = (uint16_t)(1 + rng() % 1023);
        placed++;
    }
    cw->errors = count;
}

// Codeword symbols from the lane history
static void read_codeword(struct link *lk, int64_t k, uint16_t *sym)
{
    for (int s = 0; s < BD_RS_N; s++) {
        int lane = s % LANES;
        int64_t pos = lk->lane_base[lane] + CW_LANE_BITS * k + 10 * (s / LANES);
        uint16_t v = 0;
        for (int b = 0; b < 10; b++)
            v |= (uint16_t)(lane_bit(lk, lane, pos + b) << b);
        sym[s] = v;
    }
}

static int msg_bit(const uint16_t *sym, int i)
{
    return (sym[i / 10] >> (i % 10)) & 1;
}

static uint64_t msg_field(const uint16_t *sym, int first, int width)
{
    uint64_t v = 0;
    for (int b = 0; b < width; b++)
        v |= (uint64_t)msg_bit(sym, first + b) << b;
    return v;
}

static int is_marker(const uint16_t *sym)
{
    uint64_t v = 0;
    for (int t = 0; t < 64; t++)
        v |= (uint64_t)((sym[8 * (t / 10)] >> (t % 10)) & 1) << t;
    return v == MK_FIXED;
}

static uint64_t marker_field(const uint16_t *sym, int lane, int first, int width)
{
    uint64_t v = 0;
    for (int t = first; t < first + width; t++)
        v |= (uint64_t)((sym[8 * (t / 10) + lane] >> (t % 10)) & 1) << (t - first);
    return v;
}

static uint8_t check8(uint64_t word)
{
    uint8_t crc = 0xFF;
    for (int b = 8; b < 56; b++) {
        int fb = ((crc >> 7) & 1) ^ (int)((word >> b) & 1);
        crc = (uint8_t)((crc << 1) ^ (fb ? 0x07 : 0));
    }
    return crc;
}

static int expected_status(const unsigned char *bytes, int len, int end)
{
    if (end == END_ERROR)
        return ST_ERROR;
    if (end == END_ABORT)
        return ST_RETRY;
    if (len < 64 || len > FRAME_MAX)
        return ST_LENGTH;
    uint32_t crc = (uint32_t)crc32(0, bytes, (uInt)(len - 4));
    uint32_t fcs = bytes[len - 4] | bytes[len - 3] << 8 | bytes[len - 2] << 16 | (uint32_t)bytes[len - 1] << 24;
    return crc == fcs ? ST_OK : ST_FCS;
}

// Compare a finished line frame with the client frame sent in its place
static void parse_error(struct link *lk, int dir, const char *what);

// Client frame as it must stand on the line: padded, with its FCS
static int client_want(struct client_frame *cf, unsigned char *want, int *bad_client)
{
    int len = cf->len < 60 ? 60 : cf->len;
    memset(want, 0, FRAME_MAX + 64);
    memcpy(want, cf->bytes, (size_t)(cf->len > FRAME_MAX ? FRAME_MAX : cf->len));
    uint32_t crc = (uint32_t)crc32(0, want, (uInt)len);
    for (int b = 0; b < 4; b++)
        want[len + b] = (unsigned char)(crc >> (8 * b));
    *bad_client = cf->err || cf->len > FRAME_MAX - 4;
    return len + 4;
}

// With retry on, a line frame belongs to the client frame of its sequence number
static void check_tx_retry(struct link *lk, int dir, struct line_frame *lf)
{
    char msg[256];
    unsigned char want[FRAME_MAX + 64];
    int bad_client;
    int64_t index = lf->client;
    if (lf->end == END_CUT || index < 0)
        return;

    // After a drop the sender discards what it held, so find the first new frame by content
    if (lk->session_search && lf->fresh && lf->end == END_TERM) {
        for (int64_t j = index; j < lk->nclient && j < index + 256; j++) {
            struct client_frame *cf = &lk->client[j % MAX_FRAMES];
            int len = client_want(cf, want, &bad_client);
            if (bad_client || len != lf->len || cf->cls != lf->cls || memcmp(lf->bytes, want, (size_t)len))
                continue;
            lk->skipped_at_drop += j - index;
            lk->client_next += j - index;
            lk->seq_client[lf->seq] = j;
            lf->client = index = j;
            break;
        }
        lk->session_search = 0;
    }
    if (index + 1 > lk->client_checked)
        lk->client_checked = index + 1;
    if (index >= lk->nclient) {
        snprintf(msg, sizeof(msg), "line frame %d with sequence number %d before its client frame %lld", lk->nframes,
                 lf->seq, (long long)index);
        if (lf->end != END_ABORT)
            parse_error(lk, dir, msg);
        return;
    }
    struct client_frame *cf = &lk->client[index % MAX_FRAMES];
    int len = client_want(cf, want, &bad_client);
    int wrong;
    if (lf->end == END_ABORT)
        wrong = lf->len > len || memcmp(lf->bytes, want, (size_t)lf->len) || lf->cls != cf->cls;
    else if (bad_client)
        wrong = lf->end != END_ERROR;
    else
        wrong = lf->end != END_TERM || lf->len != len || memcmp(lf->bytes, want, (size_t)len) || lf->cls != cf->cls;
    if (lf->fresh)
        cf->header_call = lf->header_call;
    if (!wrong)
        return;
    if (lk->garble || lf->garbled) {
        lk->garbled_events++;
        return;
    }
    snprintf(msg, sizeof(msg), "client frame %lld (sequence number %d, replay %d): line has %d bytes end %d class %d, "
             "expected %d bytes class %d", (long long)index, lf->seq, lf->replay, lf->len, lf->end, lf->cls, len, cf->cls);
    report(lk, dir, msg);
    lk->tx_errors++;
}

// TX latency by the START header, from the cycle in which the client bus took a frame's first segment to the first
// cycle of the symbol that holds the header bit of the START block. With retry on only the first send of a client
// frame counts. The testbench passes the cycles in which a port asks its MAC for NACK slots, and a frame taken within
// the near window of one of them is counted apart.
#define SLOT_REQUESTS 256
#define START_LAT_BINS 64
#define START_LAT_STATS (20 + START_LAT_BINS)

struct start_latency {
    int64_t count;
    int min;
    int max;
    int64_t max_client;
    int64_t max_taken;
    int64_t max_header;
    int max_len;
    int max_near;
    int64_t replays;
    int near_cycles;
    int64_t near_count;
    int near_max;
    int far_max;
    int64_t requests[SLOT_REQUESTS];
    int64_t nrequests;
    int64_t byte_count;
    int byte_min;
    int byte_max;
    int64_t bins[START_LAT_BINS];
};

static struct start_latency start_lat[2];

void bd_model_slot_request(int dir, long long now)
{
    struct start_latency *sl = &start_lat[dir];
    sl->requests[sl->nrequests++ % SLOT_REQUESTS] = now;
}

void bd_model_slot_window(int dir, int cycles)
{
    start_lat[dir].near_cycles = cycles;
}

// Whether a NACK slot request came within the near window of a take
static int near_request(struct start_latency *sl, int64_t taken, int64_t period)
{
    int64_t reach = sl->near_cycles * period + period / 2;
    int64_t lo = sl->nrequests > SLOT_REQUESTS ? sl->nrequests - SLOT_REQUESTS : 0;
    for (int64_t i = sl->nrequests - 1; i >= lo; i--) {
        int64_t r = sl->requests[i % SLOT_REQUESTS];
        if (r < taken - reach)
            return 0;
        if (r <= taken + reach)
            return 1;
    }
    return 0;
}

static void start_latency_frame(struct link *lk, int dir, int64_t index, struct line_frame *lf)
{
    struct start_latency *sl = &start_lat[dir];
    int64_t call = lf->header_call / LANE_W;
    if (lk->tx_period <= 0 || index < 0 || index > lk->nclient || index < lk->nclient - MAX_FRAMES ||
        lf->header_call < 0 || call >= lk->calls || lk->calls - call >= HIST)
        return;

    // A first send cut by ABORT can end before the client bus has taken the last segment of its frame
    int64_t taken = index < lk->nclient ? lk->client[index % MAX_FRAMES].time : lk->tx_time;
    int lat = (int)((lk->call_time[call % HIST] - taken + lk->tx_period / 2) / lk->tx_period);
    int near = sl->near_cycles > 0 && near_request(sl, taken, lk->tx_period);
    if (sl->count == 0 || lat < sl->min)
        sl->min = lat;
    if (sl->count == 0 || lat > sl->max) {
        sl->max = lat;
        sl->max_client = index;
        sl->max_taken = taken / lk->tx_period;
        sl->max_header = lk->call_time[call % HIST] / lk->tx_period;
        sl->max_len = lf->len;
        sl->max_near = near;
    }
    sl->count++;
    sl->bins[lat < 0 ? 0 : lat >= START_LAT_BINS ? START_LAT_BINS - 1 : lat]++;
    if (near) {
        sl->near_count++;
        if (lat > sl->near_max)
            sl->near_max = lat;
    } else if (lat > sl->far_max) {
        sl->far_max = lat;
    }

    // Cycles from the header symbol to the first frame byte, the point that the older measure takes
    if (lf->first_call >= call) {
        int bytes = (int)(lf->first_call - call);
        if (sl->byte_count == 0 || bytes < sl->byte_min)
            sl->byte_min = bytes;
        if (sl->byte_count == 0 || bytes > sl->byte_max)
            sl->byte_max = bytes;
        sl->byte_count++;
    }
}

// A line frame with retry on: the first send of its client frame, or a replay that is left out
static void start_latency_retry(struct link *lk, int dir, struct line_frame *lf)
{
    if (lf->end == END_CUT)
        return;
    if (lf->fresh)
        start_latency_frame(lk, dir, lf->client, lf);
    else
        start_lat[dir].replays++;
}

static long long start_latency_stat(int dir, int which)
{
    struct start_latency *sl = &start_lat[dir];
    switch (which) {
    case 0: return sl->count;
    case 1: return sl->count ? sl->max : -1;
    case 2: return sl->count ? sl->min : -1;
    case 3: return sl->max_client;
    case 4: return sl->max_taken;
    case 5: return sl->max_header;
    case 6: return sl->max_len;
    case 7: return sl->max_near;
    case 8: return sl->replays;
    case 9: return sl->near_count;
    case 10: return sl->near_count ? sl->near_max : -1;
    case 11: return sl->count > sl->near_count ? sl->far_max : -1;
    case 12: return sl->nrequests;
    case 13: return sl->byte_count;
    case 14: return sl->byte_count ? sl->byte_min : -1;
    case 15: return sl->byte_count ? sl->byte_max : -1;
    default:
        if (which >= 20 && which < 20 + START_LAT_BINS)
            return sl->bins[which - 20];
        return 0;
    }
}

static void check_tx_frame(struct link *lk, int dir, struct line_frame *lf)
{
    char msg[256];
    if (lk->retry) {
        check_tx_retry(lk, dir, lf);
        return;
    }
    if (lf->end == END_CUT) {
        if (lk->client_checked < lk->nclient) {
            lk->client_checked++;
            lk->client_cut++;
        }
        return;
    }
    if (lk->client_checked >= lk->nclient) {
        snprintf(msg, sizeof(msg), "line frame %d (%d bytes) without a client frame", lk->nframes, lf->len);
        if (lk->garble || lf->garbled) {
            lk->garbled_events++;
            return;
        }
        report(lk, dir, msg);
        lk->tx_errors++;
        return;
    }
    int index = lk->client_checked++;
    struct client_frame *cf = &lk->client[index % MAX_FRAMES];
    cf->header_call = lf->header_call;
    check_tx_time(dir, index);
    start_latency_frame(lk, dir, index, lf);

    // TX latency to the first frame byte on the lanes
    if (lk->tx_period > 0 && lf->first_call >= 0 && lk->calls - lf->first_call < HIST) {
        int64_t t = lk->call_time[lf->first_call % HIST];
        int lat = (int)((t - cf->time + lk->tx_period / 2) / lk->tx_period);
        lk->tx_lat_count++;
        if (lat < lk->tx_lat_min)
            lk->tx_lat_min = lat;
        if (lat > lk->tx_lat_max)
            lk->tx_lat_max = lat;
    }
    unsigned char want[FRAME_MAX + 64];
    int len = cf->len < 60 ? 60 : cf->len;
    memset(want, 0, sizeof(want));
    memcpy(want, cf->bytes, (size_t)(cf->len > FRAME_MAX ? FRAME_MAX : cf->len));
    uint32_t crc = (uint32_t)crc32(0, want, (uInt)len);
    for (int b = 0; b < 4; b++)
        want[len + b] = (unsigned char)(crc >> (8 * b));
    len += 4;
    int bad_client = cf->err || cf->len > FRAME_MAX - 4;
    int wrong;
    if (bad_client)
        wrong = lf->end != END_ERROR;
    else
        wrong = lf->end != END_TERM || lf->len != len || memcmp(lf->bytes, want, (size_t)len) || lf->cls != cf->cls;
    if (!wrong)
        return;
    if (lk->garble || lf->garbled) {
        lk->garbled_events++;

        // Skip client frames that a link fault replaced on the line
        for (int j = lk->client_checked; j < lk->nclient && j < lk->client_checked + 64; j++) {
            struct client_frame *later = &lk->client[j % MAX_FRAMES];
            int later_len = later->len < 60 ? 60 : later->len;
            if (later->err || later_len + 4 != lf->len || lf->cls != later->cls || lf->end != END_TERM)
                continue;
            if (memcmp(lf->bytes, later->bytes, (size_t)(later->len < later_len ? later->len : later_len)))
                continue;
            later->header_call = lf->header_call;
            // The line holds client frame j, so frames index to j - 1 are missing from it
            if (lk->tx_period > 0) {
                struct client_frame *gone = &lk->client[index % MAX_FRAMES];
                printf("model dir %d: client frames %d to %d not on the line, handed over from cycle %lld to %lld\n",
                       dir, index, j - 1, (long long)(gone->time / lk->tx_period),
                       (long long)(lk->client[(j - 1) % MAX_FRAMES].time / lk->tx_period));
            }
            lk->client_skipped += j - index;
            lk->client_checked = j + 1;
            break;
        }
        return;
    }
    int first = -1;
    for (int i = 0; i < len && i < lf->len; i++)
        if (lf->bytes[i] != want[i]) {
            first = i;
            break;
        }
    snprintf(msg, sizeof(msg),
             "client frame %d: line has %d bytes end %d class %d, expected %d bytes end %d class %d, first byte difference %d",
             index, lf->len, lf->end, lf->cls, len, bad_client ? END_ERROR : END_TERM, cf->cls, first);
    report(lk, dir, msg);
    lk->tx_errors++;
}

static void finish_frame(struct link *lk, int dir, int end)
{
    struct line_frame *lf = &lk->frames[lk->nframes % MAX_FRAMES];
    cut_frame_end(lk, dir, end);
    link_frame_end(lk, dir, end);
    free(lf->bytes);
    free(lf->rx_bytes);
    lf->bytes = (unsigned char *)malloc((size_t)lk->frame_len + 1);
    memcpy(lf->bytes, lk->frame_buf, (size_t)lk->frame_len);
    lf->rx_bytes = NULL;
    if (lk->frame_flipped) {
        lf->rx_bytes = (unsigned char *)malloc((size_t)lk->frame_len + 1);
        memcpy(lf->rx_bytes, lk->frame_rx_buf, (size_t)lk->frame_len);
        lk->fcs_frames++;
    }
    lf->len = lk->frame_len;
    lf->cls = lk->frame_cls;
    lf->end = end;
    lf->damaged = lk->frame_damaged;
    lf->damage_bytes = lk->frame_damage_bytes;
    lf->garbled = lk->frame_garbled || lk->garble || end == END_CUT;
    lf->first_cw = lk->frame_first_cw;
    lf->start_symbol = lk->frame_start_symbol;
    lf->cut_cw = lk->frame_cut_cw;
    lf->first_call = lk->frame_first_call;
    lf->header_call = lk->frame_header_call;
    lf->header_lane = lk->frame_header_lane;
    lf->delivered = 0;
    lf->seq = lk->frame_seq;
    lf->replay = lk->frame_replay;
    lf->action = lk->frame_action;
    lf->client = lk->frame_client;
    lf->fresh = lk->frame_fresh;
    lf->start_fs = lk->frame_start_fs;
    lf->start_beat = lk->frame_start_beat;
    lf->end_beat = lk->word_beat;
    lf->first_byte_beat = lk->frame_first_byte_beat;
    lf->fate = lk->frame_fate;
    lf->fault_cut = 0;
    if (lk->frame_stale) {
        int64_t same = -1;
        for (int64_t j = 0; j < lk->nclient && j < MAX_FRAMES && same < 0; j++) {
            unsigned char want[FRAME_MAX + 64];
            int bad_client;
            int len = client_want(&lk->client[j], want, &bad_client);
            if (len == lf->len && !memcmp(lf->bytes, want, (size_t)len))
                same = j;
        }
        printf("model dir %d: that frame has %d bytes, the bytes of client frame %lld\n", dir, lf->len, (long long)same);
    }
    check_tx_frame(lk, dir, lf);
    if (lk->retry)
        start_latency_retry(lk, dir, lf);

    // Receiver advances on an accepted frame that ends in sequence
    if (lk->retry) {
        const unsigned char *bytes = lf->rx_bytes ? lf->rx_bytes : lf->bytes;
        int status = expected_status(bytes, lf->len, end);
        if (lf->action == ACT_ACCEPT && !lf->damaged && !lf->garbled && (status == ST_OK || status == ST_ERROR))
            lk->rx_expected = (lk->rx_expected + 1) % SEQ_MOD;
        else if (lf->action == ACT_ACCEPT && lf->garbled && !lf->damaged)
            lk->rx_known = 0;
        lk->line_aborts += end == END_ABORT;
        lk->line_replays_damaged += !lf->fresh && lf->damaged;
        trace(dir, lf->start_fs, "line frame %d seq %d ends %d, %d bytes, status %d, damaged %d garbled %d, E now %d",
              lk->nframes, lf->seq, end, lf->len, status, lf->damaged, lf->garbled, lk->rx_expected);
    }
    lk->empty_frames += lf->len == 0 && !lf->damaged && !lf->garbled;
    // Deficit idle count of the line format specification, and the IDLE words it asks for after this frame
    lk->gap_expected = -1;
    lk->gap_idles = 0;
    lk->gap_slot_words = 0;
    lk->gap_hidden_words = 0;
    lk->gap_open_beat = -1;
    lk->gap_open_words = 0;
    if (end == END_TERM || end == END_ERROR) {
        lk->gap_expected = (lk->dic + 4 + lf->len % 8) / 8;
        lk->dic = (lk->dic + 4 + lf->len % 8) % 8;
    }
    if (lk->rate_counting && (end == END_TERM || end == END_ERROR)) {
        lk->rate_bytes += lf->len + 20;
        lk->rate_frames++;
    }
    lk->rate_counting = 0;
    lk->nframes++;
    lk->in_frame = 0;

    // Count the frame as delivered if a poisoned part of it reached the client already
    if (lk->rx_early && lk->rx_ptr == lk->nframes - 1) {
        lf->delivered = 1;
        lk->rx_ptr++;
    }
    lk->rx_early = 0;
}

// Position of a message bit on the TX lanes, as a call index
static int64_t bit_position(struct link *lk, int64_t k, int i)
{
    int s = i / 10;
    return lk->lane_base[s % LANES] + CW_LANE_BITS * k + 10 * (s / LANES) + i % 10;
}

static int64_t bit_call(struct link *lk, int64_t k, int i)
{
    return bit_position(lk, k, i) / LANE_W;
}

// Cycle in which a TX lane bit reaches the partner on its latest lane
static int64_t arrival_call(struct link *lk, int64_t pos)
{
    int late = 0;
    for (int l = 0; l < LANES; l++)
        if (lk->delay_bits[l] > late)
            late = lk->delay_bits[l];
    return (pos + late) / LANE_W + 1;
}

static void frame_byte(struct link *lk, struct codeword *cw, unsigned char v, int bit)
{
    unsigned char rx = v;
    for (int i = 0; i < cw->ncrafted; i++)
        if (cw->crafted[i] >= bit && cw->crafted[i] < bit + 8) {
            rx ^= (unsigned char)(1 << (cw->crafted[i] - bit));
            cw->consumed++;
            lk->frame_flipped = 1;
        }
    if (lk->frame_len == 0) {
        lk->frame_first_call = bit_call(lk, cw->index, bit);
        lk->frame_first_byte_beat = 5 * cw->index + bit / 1028;
    }
    if (lk->frame_len < FRAME_MAX + 32) {
        lk->frame_buf[lk->frame_len] = v;
        lk->frame_rx_buf[lk->frame_len] = rx;
    }
    lk->frame_len++;
    cw->last_frame = lk->nframes;
    cw->last_byte = lk->frame_len - 1;
    cw->last_symbol = bit / 10;
}

static void parse_error(struct link *lk, int dir, const char *what)
{
    if (lk->garble) {
        lk->garbled_events++;
        return;
    }
    report(lk, dir, what);
    lk->tx_errors++;
}

// Statistics bank index of a frame length, as the registers bin it
static int size_bin(int len)
{
    if (len <= 64)
        return 4;
    if (len <= 127)
        return 5;
    if (len <= 255)
        return 6;
    if (len <= 511)
        return 7;
    if (len <= 1023)
        return 8;
    if (len <= 1518)
        return 9;
    return 10;
}

// Register statistics of one frame ending on a client bus
static void count_frame(int64_t *bank, int status, int len)
{
    if (status == ST_RETRY)
        return;
    if (status == ST_OK) {
        bank[0]++;
        bank[13] += len;
    }
    bank[1] += status == ST_FCS;
    bank[2] += status == ST_LENGTH;
    bank[3] += status == ST_POISON;
    bank[11] += status == ST_ERROR;
    if (len >= 64 && len <= FRAME_MAX)
        bank[size_bin(len)]++;
}

// Line lanes time of a word, and its arrival at the partner's latest lane
static int64_t word_fs(struct link *lk, struct codeword *cw, int bit)
{
    return lk->call_time[bit_call(lk, cw->index, bit) % HIST];
}

static int64_t word_arrival_fs(struct link *lk, struct codeword *cw, int bit)
{
    int64_t pos = bit_position(lk, cw->index, bit);
    int64_t call = pos / LANE_W;
    return lk->call_time[call % HIST] + (arrival_call(lk, pos) - call) * lk->tx_period;
}

// A word whose symbols carry a channel error fails the raw check
static int word_hit(struct codeword *cw, int bit, int width)
{
    if (cw->errors < 0)
        return 1;
    for (int s = bit / 10; s <= (bit + width - 1) / 10; s++)
        if (cw->err[s])
            return 1;
    return 0;
}

static int cycles_up(int64_t fs, int64_t period)
{
    if (period <= 0)
        return -1;
    return (int)((fs + period - 1) / period);
}

// A NACK word on the return line of direction data
static void nack_word(struct link *data, struct link *rev, struct codeword *cw, uint64_t word, int bit, int width,
                      int clean)
{
    int seq = (int)((word >> 12) & 0xFFF);
    int event = (int)((word >> 24) & 0xFF);
    int64_t sent = word_fs(rev, cw, bit);
    int64_t arrived = word_arrival_fs(rev, cw, bit);

    // A hit copy whose raw bits still pass the check reaches the early path with wrong fields
    if (!clean && cw->errors >= 0) {
        int payload_bit = width == 60 ? bit + 4 : bit + 8;
        uint64_t raw = word ^ msg_field(cw->err, bit, 4) ^ (msg_field(cw->err, payload_bit, 56) << 8);
        if (raw != word && (raw & 15) == T_MSG && check8(raw) == (uint8_t)(raw >> 56)) {
            trace(rev == &links[0] ? 1 : 0, arrived,
                  "hit copy of NACK event %d passes its check as kind %d, seq %d, event %d", event,
                  (int)((raw >> 8) & 15), (int)((raw >> 12) & 0xFFF), (int)((raw >> 24) & 0xFF));
        }
    }
    if (data->nack_any && event == data->nack_last) {
        struct nack_event *n = &data->nacks[(data->nack_count - 1) % NACK_EVENTS];
        if (n->clean_fs < 0 && clean)
            n->clean_fs = arrived;
        return;
    }
    trace(rev == &links[0] ? 1 : 0, arrived, "NACK event %d seq %d at sender lanes, copy %s", event, seq,
          clean ? "clean" : "hit");
    data->nack_any = 1;
    data->nack_last = event;
    struct nack_event *n = &data->nacks[data->nack_count % NACK_EVENTS];
    data->nack_count++;
    memset(n, 0, sizeof(*n));
    n->event = event;
    n->seq = seq;
    n->first_fs = arrived;
    n->clean_fs = clean ? arrived : -1;
    n->first_hit = !clean;
    n->want_replay = data->retry && seq != data->tx_next_new && !data->tx_session_new && !data->tx_reset_wait;
    data->nack_first_hit += !clean;

    // Every uncorrectable pulse up to now is answered by this loss event
    while (data->pulse_head < data->pulse_tail && data->pulses[data->pulse_head % PULSES] <= sent) {
        int lat = cycles_up(sent - data->pulses[data->pulse_head % PULSES], rev->tx_period);
        if (lat > data->nack_lat_max)
            data->nack_lat_max = lat;
        data->nack_lat_count++;
        data->pulse_head++;
    }
    (void)width;
}

// A MSG word on line dir speaks for the data of the other direction, except INIT
static void handle_msg(struct link *lk, int dir, struct codeword *cw, uint64_t word, int bit, int width)
{
    struct link *data = &links[1 - dir];
    int kind = (int)((word >> 8) & 15);
    int usable = !cw->uncorrectable && !lk->line_cut;

    // Count messages sent; the copies of one NACK stand in successive blocks and count once
    if (kind != MSG_NACK) {
        lk->msg_sent++;
    } else {
        int event = (int)((word >> 24) & 0xFF);
        if (!lk->nack_msgs || event != lk->last_nack_event || lk->line_words - lk->last_nack_word > 4 * 40) {
            lk->msg_sent++;
            lk->nack_msgs++;
        }
        lk->last_nack_event = event;
        lk->last_nack_word = lk->line_words;
    }
    int clean = !word_hit(cw, bit, width);
    int epoch = (int)((word >> 12) & 0xFF);
    lk->msg_kind[kind & 7]++;
    switch (kind) {
    case MSG_ACK_CREDIT: {
        if (!usable) {
            data->lost_updates++;
            break;
        }
        int cls = (int)((word >> 24) & 7);
        if (data->ack_line != (int)((word >> 12) & 0xFFF))
            trace(1 - dir, word_arrival_fs(lk, cw, bit), "ACK %d", (int)((word >> 12) & 0xFFF));
        data->ack_line = (int)((word >> 12) & 0xFFF);
        data->ack_seen++;
        data->credit_line[cls] = (int)((word >> 27) & 0xFFFF);
        data->credit_valid[cls] = 1;
        data->credit_updates[cls]++;
        break;
    }
    case MSG_NACK:
        if (!lk->line_cut)
            nack_word(data, lk, cw, word, bit, width, clean);
        break;
    case MSG_INIT:
        lk->init_words++;
        lk->line_down = 0;
        if (!lk->tx_epoch_valid || epoch != lk->tx_epoch) {
            lk->tx_reset_wait = 0;
            lk->tx_epoch = epoch;
            lk->tx_epoch_valid = 1;
            lk->tx_inits++;
            lk->tx_session_new = 1;
            lk->session_search = 1;
            lk->session_jump = 1;
            lk->tx_next_new = 0;
        }
        if (usable && !lk->rx_retry_off && (!lk->rx_epoch_valid || epoch != lk->rx_epoch)) {
            lk->rx_epoch = epoch;
            lk->rx_epoch_valid = 1;
            lk->rx_session_down = 0;
            trace(dir, word_arrival_fs(lk, cw, bit), "INIT epoch %d in beat %lld starts a receive session", epoch,
                  (long long)lk->word_beat);
            lk->rx_expected = 0;
            lk->rx_known = 1;
            lk->rx_inits++;

            // Loss-event numbers restart with the session
            lk->nack_any = 0;
        }
        break;
    case MSG_INIT_ACK:
        // Flags raised before the session cannot be answered with a NACK, and the sender takes credit counts
        // only from those that follow its INIT_ACK
        if (usable) {
            data->init_acks++;
            data->pulse_head = data->pulse_tail;
            for (int c = 0; c < CLASSES; c++)
                data->credit_valid[c] = 0;
        }
        break;
    default:
        parse_error(lk, dir, "MSG word of an unknown kind");
    }
}

// A START word on line dir carries the cumulative ACK of the other direction's data when its valid bit is set
static void start_ack(struct link *lk, int dir, struct codeword *cw, uint64_t word, int bit)
{
    struct link *data = &links[1 - dir];
    int ack = (int)((word >> 25) & 0xFFF);
    if ((word >> 38) & 0x3FFFF)
        parse_error(lk, dir, "START word with nonzero bits above the ACK valid bit");
    if (!lk->retry && ((word >> 25) & 0x1FFF))
        parse_error(lk, dir, "START word with an ACK while retry is off");
    if (!((word >> 37) & 1)) {
        if (ack)
            parse_error(lk, dir, "START word with an ACK field but no valid bit");
        return;
    }
    lk->start_acks++;

    // The receiver never sees a START in an uncorrectable codeword or on a cut line
    if (cw->uncorrectable || lk->line_cut)
        return;
    if (data->ack_line != ack)
        trace(1 - dir, word_arrival_fs(lk, cw, bit), "ACK %d in a START word", ack);
    data->ack_line = ack;
    data->ack_seen++;
}

// Sequence number of a START: the sender's next new number or a replay inside the window
static void start_retry(struct link *lk, int dir, struct codeword *cw)
{
    char text[160];
    int seq = lk->frame_seq;
    int previous = lk->last_start_seq;
    int first = lk->tx_session_new;
    lk->frame_client = -1;
    lk->frame_fresh = 1;
    lk->frame_action = ACT_ACCEPT;
    lk->frame_stale = 0;
    if (!lk->retry)
        return;

    // A START that leaves after a core reset and before the sender's next INIT belongs to no session
    if (lk->tx_reset_wait && lk->frame_header_call / LANE_W >= lk->restart_call) {
        lk->frame_fresh = 0;
        lk->frame_action = ACT_UNKNOWN;
        lk->frame_stale = 1;
        lk->stale_starts++;
        printf("model dir %d: START with sequence number %d in cycle %lld, after the core reset and before an INIT\n",
               dir, seq, (long long)(lk->frame_header_call / LANE_W));
        return;
    }
    if (lk->tx_session_new && seq != 0) {
        snprintf(text, sizeof(text), "first frame of a session has sequence number %d", seq);
        parse_error(lk, dir, text);
    }
    if (!lk->tx_session_new && seq != (lk->last_start_seq + 1) % SEQ_MOD)
        lk->rewinds++;
    lk->last_start_seq = seq;
    lk->frame_fresh = lk->tx_session_new || seq == lk->tx_next_new;
    if (lk->frame_fresh && !first && seq == 0)
        lk->seq_wraps++;
    if (!lk->frame_fresh && !first && seq == 0 && previous == SEQ_MOD - 1)
        lk->replay_wraps++;
    if (lk->frame_fresh) {
        lk->frame_client = lk->client_next++;
        lk->seq_client[seq] = lk->frame_client;
        lk->tx_next_new = (seq + 1) % SEQ_MOD;
        lk->tx_session_new = 0;
    } else {
        int back = (lk->tx_next_new - seq + SEQ_MOD) % SEQ_MOD;
        if (back < 1 || back >= SEQ_HALF) {
            snprintf(text, sizeof(text), "START with sequence number %d outside the window (next new %d)", seq,
                     lk->tx_next_new);
            parse_error(lk, dir, text);
            lk->window_errors++;
        } else {
            lk->frame_client = lk->seq_client[seq];
        }
        lk->line_replays++;

        // Replay latency of every loss event that asked for this frame
        int64_t lo = lk->nack_count > 64 ? lk->nack_count - 64 : 0;
        for (int64_t i = lo; i < lk->nack_count; i++) {
            struct nack_event *n = &lk->nacks[i % NACK_EVENTS];
            if (n->resolved || n->seq != seq || lk->frame_start_fs < n->first_fs)
                continue;
            n->resolved = 1;
            int64_t from = n->clean_fs >= 0 ? n->clean_fs : n->first_fs;
            int lat = cycles_up(lk->frame_start_fs - from, lk->tx_period);
            int lat_first = cycles_up(lk->frame_start_fs - n->first_fs, lk->tx_period);
            trace(dir, lk->frame_start_fs, "replay START seq %d answers NACK event %d after %d cycles", seq, n->event,
                  lat);
            if (lat > lk->replay_lat_max)
                lk->replay_lat_max = lat;
            if (lat_first > lk->replay_lat_first_max)
                lk->replay_lat_first_max = lat_first;
            lk->replay_lat_count++;
        }
    }

    // Receiver with its own retry off, or with its session down after retry came back on
    if (!cw->uncorrectable && (lk->rx_retry_off || lk->rx_session_down)) {
        lk->frame_action = lk->rx_retry_off ? ACT_PLAIN : ACT_DOWN;
        lk->rx_down_drops += lk->frame_action == ACT_DOWN;
        trace(dir, lk->frame_start_fs, "line frame %d START seq %d client %lld in beat %lld %s", lk->nframes, seq,
              (long long)lk->frame_client, (long long)lk->word_beat,
              lk->rx_retry_off ? "delivered with retry off" : "dropped, session down");
        return;
    }

    // Receiver decision against its expected number
    if (cw->uncorrectable || !lk->rx_known) {
        lk->frame_action = ACT_UNKNOWN;
        trace(dir, lk->frame_start_fs, "line frame %d START seq %d replay %d client %lld cw %lld unknown (E %d)",
              lk->nframes, seq, lk->frame_replay, (long long)lk->frame_client, (long long)cw->index, lk->rx_expected);
        return;
    }
    int d = (seq - lk->rx_expected + SEQ_MOD) % SEQ_MOD;
    if (d == 0) {
        lk->frame_action = ACT_ACCEPT;
    } else if (d < SEQ_HALF) {
        lk->frame_action = ACT_FUTURE;
        lk->line_future++;
    } else {
        lk->frame_action = ACT_DUP;
        lk->line_dup++;
    }
    trace(dir, lk->frame_start_fs, "line frame %d START seq %d replay %d client %lld cw %lld %s (E %d)", lk->nframes,
          seq, lk->frame_replay, (long long)lk->frame_client, (long long)cw->index,
          lk->frame_action == ACT_ACCEPT ? "accept" : lk->frame_action == ACT_FUTURE ? "future" : "dup",
          lk->rx_expected);
}

// Exact MAC rate between marker codewords: count whole frames from the first START after one marker to the first
// START after the last marker of the window at which no more marker debt is owed than at the start. Any debt paid
// beyond that is added back to the words, so the rate needs no resolution.
static void rate_start(struct link *lk)
{
    int debt_free = lk->kept_idles >= 4 && lk->word_beat > lk->marker_pay_beat;
    if (lk->rate_state == 2 && (!lk->rate_debt_free || debt_free)) {
        lk->rate_start_word = lk->line_words;
        lk->rate_bytes = 0;
        lk->rate_frames = 0;
        lk->rate_dic_start = lk->dic;
        lk->rate_owed_start = lk->rate_debt_free ? 0 : lk->owed;
        lk->rate_marker_owed_start = lk->owed;
        lk->rate_edge_beat = lk->word_beat;
        lk->rate_state = 3;
    } else if (lk->rate_state == 4 && (lk->rate_debt_free ? debt_free : lk->owed <= lk->rate_owed_start)) {
        lk->rate_end_word = lk->line_words;
        lk->rate_dic_end = lk->dic;
        lk->rate_owed_end = lk->rate_debt_free ? 0 : lk->owed;
        lk->rate_marker_owed_end = lk->owed;
        lk->rate_edge_beat = lk->word_beat;
        lk->rate_state = 5;
    }
    lk->rate_counting = lk->rate_state == 3 || lk->rate_state == 4;
}

// A slot beat that holds the START at an end of a debt-free window added debt after that START, so the window
// end moves to the next debt-free START. The slot words of such a beat follow its START inside the same frame.
static void rate_slot_edge(struct link *lk, int64_t beat)
{
    if (!lk->rate_debt_free || beat != lk->rate_edge_beat)
        return;
    if (lk->rate_state == 3) {
        lk->rate_state = 2;
        lk->rate_counting = 0;
    } else if (lk->rate_state == 5) {
        lk->rate_state = 4;
        lk->rate_counting = 1;
    }
}

// Follow the deficit IDLE words kept at the START that ends a gap. While any debt is owed at least one in four
// of them is deleted, so four kept in a row since the debt last grew show that none is owed.
static void kept_gap(struct link *lk)
{
    int64_t kept = lk->gap_idles - lk->gap_slot_words;
    if (lk->gap_expected < 0 || kept < lk->gap_expected || lk->word_beat <= lk->marker_pay_beat)
        lk->kept_idles = 0;
    else
        lk->kept_idles += lk->gap_expected;
}

static void rate_marker(struct link *lk)
{
    if (lk->rate_state == 1) {
        lk->rate_state = 2;
        lk->rate_markers = 0;
    } else if (lk->rate_state == 3 && ++lk->rate_markers >= lk->rate_from_marker) {
        lk->rate_state = 4;
    }
}

void bd_model_rate(int dir, int markers)
{
    struct link *lk = &links[dir];
    lk->rate_state = 1;
    lk->rate_from_marker = markers;
    lk->rate_debt_free = 0;
}

// The same window from a START at which no debt is owed to the first such START after the last marker, so every
// word of the line between them counts and none is added back
void bd_model_rate_debt_free(int dir, int markers)
{
    bd_model_rate(dir, markers);
    links[dir].rate_debt_free = 1;
}

void bd_model_retry(int dir, int on)
{
    struct link *lk = &links[dir];
    lk->retry = on;
    lk->tx_session_new = 1;
    lk->session_search = 1;
    lk->session_jump = 1;
}

// The receiving core was reset: its expected number and epoch are gone until the next INIT
void bd_model_rx_reset(int dir)
{
    struct link *lk = &links[dir];
    lk->rx_epoch_valid = 0;
    lk->rx_known = 0;
    lk->session_jump = 1;
}

// The receiver of direction dir has its CTRL.RETRY_EN written while its partner keeps retry on. Frames that start
// after the call take the new mode, so the caller keeps the line quiet across the write.
void bd_model_rx_retry(int dir, int on)
{
    struct link *lk = &links[dir];
    lk->rx_retry_off = !on;
    lk->rx_session_down = 1;
    lk->rx_epoch_valid = 0;
    lk->session_jump = 1;
}

// Uncorrectable pulse of the receiver of direction dir
void bd_model_uncorr(int dir, long long now)
{
    struct link *lk = &links[dir];
    trace(dir, now, "uncorrectable flag at receiver");
    lk->pulses[lk->pulse_tail % PULSES] = now;
    lk->pulse_tail++;
    lk->pulse_total++;
}

// Pay words of debt, the marker debt first
static void pay_words(struct link *lk, int64_t words)
{
    if (words <= 0)
        return;
    int marker = words < lk->marker_debt ? (int)words : lk->marker_debt;
    lk->marker_debt -= marker;
    words -= marker;
    lk->slot_debt = words >= lk->slot_debt ? 0 : (int)(lk->slot_debt - words);
}

static void add_slot_debt(struct link *lk, int words)
{
    lk->kept_idles = 0;
    lk->slot_debt = lk->slot_debt + words > 255 ? 255 : lk->slot_debt + words;
}

// A slot beat adds its four SLOT words once. A gap word at word 1 of this beat that the last gap counted as a
// deficit idle word was one of them, so the gap kept one word fewer and paid that much more.
static void slot_beat_debt(struct link *lk, int64_t beat)
{
    if (beat == lk->debt_beat)
        return;
    lk->debt_beat = beat;
    add_slot_debt(lk, 4);
    rate_slot_edge(lk, beat);
    if (beat != lk->debt_open_beat)
        return;
    int64_t before = lk->debt_open_missing > 0 ? lk->debt_open_missing : 0;
    int64_t after = lk->debt_open_missing + lk->debt_open_words;
    pay_words(lk, (after > 0 ? after : 0) - before);
    lk->debt_open_beat = -1;
}

// IDLE words missing from a gap of the deficit idle count pay the debt. Words beyond the count stand in slots or
// fill an idle line. The filler words pay the debt too, one in four of them at least, since the line does not show
// whether a message waited. The words of the slot beats that INIT and INIT_ACK may hide are left out.
static void pay_debt(struct link *lk)
{
    int64_t expected = lk->gap_expected < 0 ? 0 : lk->gap_expected;
    int64_t missing = expected - (lk->gap_idles - lk->gap_slot_words);
    int64_t filler = -missing - lk->gap_hidden_words;
    if (filler >= 4)
        pay_words(lk, filler / 4);
    if (lk->gap_expected < 0)
        return;
    lk->debt_open_beat = -1;
    if (lk->gap_open_beat == lk->word_beat && lk->gap_open_words > 0) {
        lk->debt_open_beat = lk->gap_open_beat;
        lk->debt_open_words = lk->gap_open_words;
        lk->debt_open_missing = missing;
    }
    pay_words(lk, missing);
}

// Sort a gap word at word 1 of a block. It stands in a slot if its beat is a known slot beat or if it carries a
// NACK copy. A NACK, INIT or INIT_ACK in a gap asked for a slot beat that an idle line may hide, so each INIT and
// INIT_ACK adds the four words of one such beat.
static void gap_word(struct link *lk, struct codeword *cw, uint64_t word, int type, int bit, int block_bit)
{
    int kind = type == T_MSG ? (int)((word >> 8) & 15) : 0;
    int64_t beat = 5 * cw->index + block_bit / 1028;
    if (kind == MSG_INIT || kind == MSG_INIT_ACK) {
        add_slot_debt(lk, 4);
        lk->gap_hidden_words += 4;
    }
    if ((bit - block_bit - 1) / 64 != 1)
        return;
    if (kind == MSG_NACK)
        slot_beat_debt(lk, beat);
    if (beat == lk->debt_beat) {
        lk->gap_slot_words++;
        return;
    }
    if (beat != lk->gap_open_beat) {
        lk->gap_open_beat = beat;
        lk->gap_open_words = 0;
    }
    lk->gap_open_words++;
}

// Inside a frame an IDLE or MSG word at word 1 of a block stands in a SLOT, and one elsewhere is counted apart.
// Beats are counted once each.
static void count_slot(struct link *lk, struct codeword *cw, int msg, int bit, int block_bit)
{
    int64_t beat = 5 * cw->index + block_bit / 1028;
    int in_window = lk->rate_state == 3 || lk->rate_state == 4;
    int off_word1 = (bit - block_bit - 1) / 64 != 1;
    lk->slot_words++;
    slot_beat_debt(lk, beat);
    lk->slot_msgs += msg;
    lk->slot_off_word1 += off_word1;
    if (beat != lk->slot_last_beat)
        lk->slot_beats++;
    lk->slot_last_beat = beat;
    if (!in_window)
        return;
    lk->rate_slot_words++;
    lk->rate_slot_msgs += msg;
    lk->rate_slot_off_word1 += off_word1;
    if (beat != lk->rate_slot_last_beat)
        lk->rate_slot_beats++;
    lk->rate_slot_last_beat = beat;
}

// A frame cut on the line ends with an ERROR word in word 0 of the first beat of FAULT or IDLE words. Returns 2
// for a cut by FAULT words, 1 for a cut by IDLE words and 0 for a frame's own ERROR end. A frame that the client
// marked bad can end with its own ERROR in the same place, so its client frame decides when IDLE words follow.
static int cut_error(struct link *lk, const uint16_t *msg, int bit, int block_bit)
{
    unsigned char want[FRAME_MAX + 64];
    int bad;
    if (block_bit % 1028 || bit != block_bit + 5 || msg_field(msg, block_bit + 1, 4) != 0xF)
        return 0;
    int next = (int)msg_field(msg, bit + 60, 4);
    if (next == T_FAULT)
        return 2;
    if (next != T_IDLE)
        return 0;
    int64_t index = lk->retry ? lk->frame_client : lk->client_checked;
    if (index < 0 || index >= lk->nclient || index < lk->nclient - MAX_FRAMES)
        return lk->frame_len < FRAME_MAX - 4;
    client_want(&lk->client[index % MAX_FRAMES], want, &bad);
    return !bad;
}

// A frame cut by FAULT words takes the receiver's link down with the frame open
static void fault_cut_frame(struct link *lk, int dir)
{
    finish_frame(lk, dir, END_CUT);
    if (lk->frames[(lk->nframes - 1) % MAX_FRAMES].len > 0) {
        lk->frames[(lk->nframes - 1) % MAX_FRAMES].fault_cut = 1;
        lk->fault_cut_frames++;
    }
}

// Walk one word of the line stream
static void parse_word(struct link *lk, int dir, struct codeword *cw, const uint16_t *msg, int ctrl, int first_ctrl,
                       int bit, int block_bit)
{
    char text[160];
    uint64_t word;
    lk->line_words++;
    lk->word_beat = 5 * cw->index + bit / 1028;
    cut_word(lk, dir, cw, msg, ctrl, first_ctrl, bit, block_bit);
    link_word(lk, dir, cw, msg, ctrl, first_ctrl, bit);
    if (lk->in_frame && cw->uncorrectable) {
        if (!lk->frame_damaged) {
            lk->frame_cut_cw = cw->index;
            lk->frame_damage_bytes = lk->frame_len;
        }
        lk->frame_damaged = 1;
    }
    if (!ctrl) {
        word = msg_field(msg, bit, 64);
        if (!lk->in_frame) {
            parse_error(lk, dir, "data word outside a frame");
            return;
        }
        for (int j = 0; j < 8; j++)
            frame_byte(lk, cw, (unsigned char)(word >> (8 * j)), bit + 8 * j);
        return;
    }

    // Control words carry the payload from word bit 8
    int payload_bit = first_ctrl ? bit + 4 : bit + 8;
    int type = (int)msg_field(msg, bit, 4);
    uint64_t payload = msg_field(msg, payload_bit, 56);
    word = (payload << 8) | (uint64_t)type;
    if (!first_ctrl && msg_field(msg, bit + 4, 4))
        parse_error(lk, dir, "control word with nonzero reserved bits");

    if ((type == T_IDLE || type == T_MSG) && !lk->in_frame) {
        lk->gap_idles++;
        gap_word(lk, cw, word, type, bit, block_bit);
    }
    if (type != T_FAULT && lk->fault_run) {
        printf("model dir %d: fault words end in cycle %lld\n", dir, (long long)bit_call(lk, cw->index, bit));
        lk->fault_run = 0;
    }
    if ((type == T_IDLE || type == T_MSG) && lk->in_frame)
        count_slot(lk, cw, type == T_MSG, bit, block_bit);
    switch (type) {
    case T_IDLE:
    case T_ERROR:
    case T_ABORT:
        if (payload) {
            snprintf(text, sizeof(text), "type %d word with payload %014llx", type, (unsigned long long)payload);
            parse_error(lk, dir, text);
        }
        if (type == T_IDLE)
            break;
        if (!lk->in_frame) {
            parse_error(lk, dir, "ERROR or ABORT outside a frame");
            break;
        }
        if (type == T_ERROR) {
            int cut = cut_error(lk, msg, bit, block_bit);
            if (cut == 2)
                fault_cut_frame(lk, dir);
            else
                finish_frame(lk, dir, cut ? END_CUT : END_ERROR);
            break;
        }
        finish_frame(lk, dir, END_ABORT);
        break;
    case T_START:
        if (check8(word) != (uint8_t)(word >> 56))
            parse_error(lk, dir, "START word with a bad check field");
        else
            start_ack(lk, dir, cw, word, bit);
        if (lk->in_frame) {
            parse_error(lk, dir, "START inside a frame");
            finish_frame(lk, dir, END_CUT);
        }
        lk->in_frame = 1;
        lk->frame_len = 0;
        lk->frame_cls = (int)((word >> 20) & 7);
        lk->frame_damaged = cw->uncorrectable;
        lk->frame_damage_bytes = 0;
        lk->frame_cut_cw = -1;
        lk->frame_flipped = 0;
        lk->frame_garbled = lk->garble_next;
        lk->garble_next = 0;
        lk->frame_first_cw = (int)cw->index;
        lk->frame_start_symbol = (int64_t)BD_RS_N * cw->index + bit / 10;
        lk->frame_start_beat = lk->word_beat;
        lk->starts_while_down += lk->line_down && lk->retry;
        lk->frame_first_byte_beat = -1;
        lk->frame_fate = FATE_NONE;
        lk->frame_first_call = -1;
        lk->frame_header_call = bit_position(lk, cw->index, block_bit - block_bit % 10);
        lk->frame_header_lane = (block_bit / 10) % LANES;
        lk->frame_seq = (int)((word >> 8) & 0xFFF);
        lk->frame_replay = (int)((word >> 23) & 3);
        lk->frame_start_fs = word_fs(lk, cw, bit);
        start_retry(lk, dir, cw);

        // IDLE words missing from the gap paid marker debt, and extra ones cost rate
        if (lk->gap_expected > lk->gap_idles)
            lk->owed -= lk->gap_expected - lk->gap_idles;
        pay_debt(lk);
        if (lk->gap_expected >= 0 && lk->gap_idles > lk->gap_expected && (lk->rate_state == 3 || lk->rate_state == 4))
            lk->rate_gap_extra += lk->gap_idles - lk->gap_expected;
        kept_gap(lk);
        lk->gap_expected = -1;
        rate_start(lk);
        break;
    case T_MSG:
        if (lk->word_beat != lk->msg_beat) {
            lk->msg_beat = lk->word_beat;
            lk->msg_beat_words = 0;
        }
        if (++lk->msg_beat_words > lk->msg_beat_most)
            lk->msg_beat_most = lk->msg_beat_words;
        lk->msg_beats_three += lk->msg_beat_words == 3;
        if (20 * cw->index + block_bit / 257 == lk->msg_block)
            lk->msg_blocks_shared++;
        lk->msg_block = 20 * cw->index + block_bit / 257;
        if (check8(word) != (uint8_t)(word >> 56))
            parse_error(lk, dir, "MSG word with a bad check field");
        else
            handle_msg(lk, dir, cw, word, bit, first_ctrl ? 60 : 64);
        break;
    case T_FAULT:
        // FAULT words replace the stream
        lk->line_down = 1;
        if (!lk->fault_run)
            printf("model dir %d: fault words from cycle %lld\n", dir, (long long)bit_call(lk, cw->index, bit));

        // Remote fault drops the link at the receiving port, whose sender then owes no replay until its next INIT
        if (links[1 - dir].retry && !links[1 - dir].tx_reset_wait) {
            links[1 - dir].tx_reset_wait = 1;
            links[1 - dir].restart_call = links[1 - dir].calls;
        }
        lk->fault_run = 1;
        if (lk->in_frame) {
            parse_error(lk, dir, "FAULT word inside a frame that no ERROR word ended");
            fault_cut_frame(lk, dir);
        }
        break;
    default:
        if (type >= T_TERM0) {
            int n = type - T_TERM0;
            if (!lk->in_frame) {
                parse_error(lk, dir, "TERM outside a frame");
                break;
            }
            for (int j = 0; j < n; j++)
                frame_byte(lk, cw, (unsigned char)(word >> (8 * j + 8)), payload_bit + 8 * j);
            if (payload >> (8 * n))
                parse_error(lk, dir, "TERM with nonzero bytes beyond its count");
            cw->term_frame = lk->nframes;
            if (bit / 1028 == (cw->marker ? 1 : 0))
                cw->head_frame = lk->nframes;
            finish_frame(lk, dir, END_TERM);
        } else {
            snprintf(text, sizeof(text), "invalid word type %d on the line", type);
            parse_error(lk, dir, text);
        }
    }
}

static void scramble_block(struct link *lk, uint16_t *msg, int first)
{
    for (int j = 0; j < 256; j++) {
        int o = (int)(((lk->scr >> 57) ^ (lk->scr >> 18)) & 1);
        lk->scr = ((lk->scr << 1) | (uint64_t)o) & SCR_MASK;
        int i = first + 1 + j;
        if (o)
            msg[i / 10] ^= (uint16_t)(1 << (i % 10));
    }
}

static void parse_codeword(struct link *lk, int dir, struct codeword *cw, uint16_t *msg)
{
    int marker = is_marker(msg);
    char text[160];
    cw->marker = marker;
    if (marker) {
        for (int lane = 0; lane < LANES; lane++) {
            int num = (int)marker_field(msg, lane, 64, 4);
            int inv = (int)marker_field(msg, lane, 68, 4);
            int bip = (int)marker_field(msg, lane, 72, 8);
            int bipn = (int)marker_field(msg, lane, 80, 8);
            uint64_t fixed = marker_field(msg, lane, 0, 64);
            uint32_t fixed2 = (uint32_t)marker_field(msg, lane, 88, 32);
            if (num != lane || inv != (~lane & 15) || bipn != (~bip & 255) || fixed != MK_FIXED || fixed2 != MK_FIXED2) {
                snprintf(text, sizeof(text), "marker fields wrong on lane %d of codeword %lld", lane, (long long)cw->index);
                parse_error(lk, dir, text);
            }
        }
        if (msg_field(msg, 960, 64) || msg_field(msg, 1024, 4))
            parse_error(lk, dir, "marker beat bits 960..1027 not zero");
        lk->scr = SCR_SEED;
        lk->scr_valid = 1;
        lk->line_words += 16;
        lk->owed += 16;
        lk->kept_idles = 0;
        lk->marker_pay_beat = 5 * cw->index + 6;
        lk->marker_debt = lk->marker_debt > 255 - 16 ? 255 : lk->marker_debt + 16;
        lk->marker_ring[lk->markers_seen % 64] = cw->index;
        lk->markers_seen++;
        rate_marker(lk);
    }
    if (!lk->scr_valid)
        return;
    int frames_before = lk->nframes - (lk->in_frame ? 0 : 1);

    for (int beat = marker ? 1 : 0; beat < 5; beat++) {
        for (int q = 0; q < 4; q++) {
            int first = 1028 * beat + 257 * q;
            if (lk->parse_limit > 0 && first + 257 > lk->parse_limit) {
                beat = 5;
                break;
            }
            scramble_block(lk, msg, first);
            int header = msg_bit(msg, first);
            if (header) {
                for (int w = 0; w < 4; w++)
                    parse_word(lk, dir, cw, msg, 0, 0, first + 1 + 64 * w, first);
                continue;
            }
            int mask = (int)msg_field(msg, first + 1, 4);
            if (!mask) {
                parse_error(lk, dir, "control block with mask 0");
                continue;
            }
            int bit = first + 5;
            int seen_ctrl = 0;
            for (int w = 0; w < 4; w++) {
                int ctrl = (mask >> w) & 1;
                int first_ctrl = ctrl && !seen_ctrl;
                parse_word(lk, dir, cw, msg, ctrl, first_ctrl, bit, first);
                bit += first_ctrl ? 60 : 64;
                seen_ctrl |= ctrl;
            }
        }
    }

    // Mark every frame with a word in this codeword, because a crafted flip outside frame bytes can hit any of
    // their control words and has no predictable outcome
    if (cw->consumed < cw->ncrafted) {
        if (lk->in_frame)
            lk->frame_garbled = 1;
        else
            lk->garble_next = 1;
        for (int64_t f = frames_before < 0 ? 0 : frames_before; f < lk->nframes; f++)
            lk->frames[f % MAX_FRAMES].garbled = 1;
    }
}

// Find a word of codeword k that a few flipped bits turn into FAULT(0x02), and set its errors. The codeword is
// descrambled on a copy with the scrambler state that the parse will have. Mode 1 takes the first IDLE word from
// beat 1 on; mode 2 takes an IDLE or TERM 0 word whose flipped bits all fall in one symbol.
static int craft_fault_word(struct link *lk, int dir, struct codeword *cw, const uint16_t *truth)
{
    uint16_t msg[BD_RS_N];
    uint64_t saved = lk->scr;
    int found = -1;
    int flip[8];
    int nflip = 0;
    if (!lk->scr_valid || is_marker(truth))
        return 0;
    memcpy(msg, truth, sizeof(msg));
    for (int beat = 0; beat < 5 && found < 0; beat++) {
        for (int q = 0; q < 4 && found < 0; q++) {
            int first = 1028 * beat + 257 * q;
            scramble_block(lk, msg, first);
            if (beat == 0 || msg_bit(msg, first))
                continue;
            int mask = (int)msg_field(msg, first + 1, 4);
            int bit = first + 5;
            int seen_ctrl = 0;
            for (int w = 0; w < 4 && found < 0; w++) {
                int ctrl = (mask >> w) & 1;
                int first_ctrl = ctrl && !seen_ctrl;
                int width = first_ctrl ? 60 : 64;
                int payload_bit = first_ctrl ? bit + 4 : bit + 8;
                if (ctrl && msg_field(msg, payload_bit, 56) == 0) {
                    int type = (int)msg_field(msg, bit, 4);
                    int change = type == T_IDLE ? T_IDLE ^ T_FAULT : type == T_TERM0 ? T_TERM0 ^ T_FAULT : 0;
                    nflip = 0;
                    for (int b = 0; b < 4; b++)
                        if ((change >> b) & 1)
                            flip[nflip++] = bit + b;
                    flip[nflip++] = payload_bit + 1;
                    if (change && (lk->fault_mode == 1 ? type == T_IDLE : flip[0] / 10 == flip[nflip - 1] / 10))
                        found = bit;
                }
                bit += width;
                seen_ctrl |= ctrl;
            }
        }
    }
    lk->scr = saved;
    if (found < 0)
        return 0;
    memset(cw->err, 0, sizeof(cw->err));
    if (lk->fault_mode == 1) {
        uint16_t delta[BD_RS_K];
        memset(delta, 0, sizeof(delta));
        for (int i = 0; i < nflip; i++)
            delta[flip[i] / 10] ^= (uint16_t)(1 << (flip[i] % 10));
        bd_rs_encode(delta, cw->err);
        cw->err[rng() % 102] ^= (uint16_t)(1 + rng() % 1023);
    } else {
        for (int i = 0; i < nflip; i++)
            cw->err[flip[i] / 10] ^= (uint16_t)(1 << (flip[i] % 10));
    }
    cw->errors = 1;
    lk->fault_words++;
    printf("model dir %d: FAULT(0x02) written at message bit %d of codeword %lld, mode %d\n", dir, found,
           (long long)cw->index, lk->fault_mode);
    return 1;
}

// Judge a complete codeword and walk its words
static void complete_codeword(struct link *lk, int dir, int64_t k)
{
    struct codeword *cw = cw_slot(lk, k);
    uint16_t line[BD_RS_N], truth[BD_RS_N], rx[BD_RS_N], syn[BD_RS_NSYM];
    char text[160];
    read_codeword(lk, k, line);
    if (cw->index != k || k == 0) {
        memset(cw, 0, sizeof(*cw));
        cw->index = k;
        cw->last_frame = -1;
        cw->term_frame = -1;
        cw->head_frame = -1;
    }
    for (int s = MASK_FIRST; s < BD_RS_N; s++)
        line[s] ^= LINE_MASK;
    if (cw->errors < 0) {
        for (int s = 0; s < BD_RS_N; s++)
            cw->err[s] = line[s] ^ (s >= MASK_FIRST ? LINE_MASK : 0);
    }

    // Symbol errors injected by the transmitter itself
    memcpy(truth, line, sizeof(line));
    if (lk->restart_pending && bd_rs_syndromes(truth, syn) && bd_rs_decode(truth, NULL, 0) < 0) {
        int zero_from = BD_RS_N;
        while (zero_from > 0 && line[zero_from - 1] == (zero_from - 1 >= MASK_FIRST ? LINE_MASK : 0))
            zero_from--;
        printf("model dir %d: TX stream stopped at codeword %lld after the restart, in cycle %lld, its line symbols zero from %d, line frame %d %s with %d bytes\n",
               dir, (long long)k,
               (long long)(links[0].tx_period > 0 ? lk->call_time[(lk->calls - 1) % HIST] / links[0].tx_period : 0),
               zero_from, lk->nframes, lk->in_frame ? "open" : "next", lk->in_frame ? lk->frame_len : 0);

        // Walk the whole blocks that left before the stream stopped as words of an uncorrectable codeword, because
        // the partner receives them and must poison them. With retry on the old session's frames are not followed.
        if (!lk->retry && zero_from < BD_RS_N && lk->scr_valid) {
            memcpy(truth, line, sizeof(line));
            cw->uncorrectable = 1;
            cw->errors = 16;
            lk->parse_limit = 10 * zero_from;
            parse_codeword(lk, dir, cw, truth);
            lk->parse_limit = 0;
        }
        tx_cut(lk, dir);
        return;
    }
    memcpy(truth, line, sizeof(line));
    if (bd_rs_syndromes(truth, syn)) {
        int injected = bd_rs_decode(truth, NULL, 0);
        if (injected < 0) {
            snprintf(text, sizeof(text), "TX codeword %lld is not a codeword", (long long)k);
            parse_error(lk, dir, text);
            memcpy(truth, line, sizeof(line));
        } else {
            lk->tx_inj_cw++;
            lk->tx_inj_sym += injected;
            if (injected > lk->tx_inj_max) {
                lk->tx_inj_max = injected;
                lk->tx_inj_at_max = 0;
            }
            lk->tx_inj_at_max += injected == lk->tx_inj_max;
        }
    }

    // Codewords judged ahead of their bits can still take a FAULT word
    if (lk->lookahead > 0 && lk->fault_left > 0 && k >= lk->fault_next && cw->errors == 0 && !cw->spoiled &&
        craft_fault_word(lk, dir, cw, truth)) {
        lk->fault_left--;
        lk->fault_next = k + lk->fault_every;
    }

    // Decode what the partner receives
    int corrupt = 0;
    for (int s = 0; s < BD_RS_N; s++) {
        rx[s] = line[s] ^ cw->err[s];
        corrupt += rx[s] != truth[s];
    }
    uint16_t received[BD_RS_N];
    memcpy(received, rx, sizeof(rx));
    int fixed = bd_rs_decode(rx, NULL, 0);
    lk->cw_total++;
    if (cw->ncrafted || cw->spoiled) {
        // A crafted codeword decodes clean and carries flipped bits
    } else if (lk->bypass) {
        cw->uncorrectable = corrupt > 0;
    } else if (fixed < 0) {
        cw->uncorrectable = 1;
        lk->cw_uncorr++;
    } else if (memcmp(rx, truth, sizeof(rx))) {
        cw->uncorrectable = 1;
        lk->cw_miscorrect++;
    } else if (fixed > 0) {
        lk->cw_corrected++;
        lk->sym_corrected += fixed;
        for (int s = 0; s < BD_RS_N; s++)
            if (received[s] != truth[s])
                lk->lane_sym[s % LANES]++;
    }
    cw->errors = cw->uncorrectable ? 16 : corrupt;
    if (cw->uncorrectable)
        trace(dir, lk->call_time[((lk->base + CW_LANE_BITS * k) / LANE_W) % HIST], "codeword %lld uncorrectable",
              (long long)k);

    // Last bit at the partner lanes, after the channel delay
    int64_t call = (lk->base + CW_LANE_BITS * k + CW_LANE_BITS - 1) / LANE_W;
    int64_t latest = call;
    for (int l = 0; l < LANES; l++) {
        int64_t c = (lk->lane_base[l] + CW_LANE_BITS * k + CW_LANE_BITS - 1 + lk->delay_bits[l]) / LANE_W;
        if (c > latest)
            latest = c;
    }
    cw->lane_time = lk->call_time[call % HIST] + (latest - call + 1) * lk->tx_period;

    parse_codeword(lk, dir, cw, truth);
}

// Choose the errors of every codeword up to k
static void make_upto(struct link *lk, int64_t k)
{
    while (lk->made_cw <= k) {
        if (lk->made_cw == 0) {
            struct codeword *cw0 = cw_slot(lk, 0);
            memset(cw0, 0, sizeof(*cw0));
            cw0->last_frame = -1;
            cw0->term_frame = -1;
            cw0->head_frame = -1;
        } else {
            make_damage(lk, lk->made_cw);
        }
        lk->made_cw++;
    }
}

void bd_model_step(int dir, long long now, const svBitVecVal *tx, svBitVecVal *rx)
{
    struct link *lk = &links[dir];
    int64_t n = lk->calls;
    uint32_t(*words)[4] = lk->hist[n % HIST];
    lk->call_time[n % HIST] = now;
    for (int l = 0; l < LANES; l++) {
        memset(words[l], 0, sizeof(words[l]));
        for (int b = 0; b < LANE_W; b++) {
            int bit = LANE_W * l + b;
            words[l][b >> 5] |= ((tx[bit >> 5] >> (bit & 31)) & 1u) << (b & 31);
        }
    }
    for (int i = 0; i < 32; i++)
        rx[i] = tx[i];

    // Send the bits of an earlier call while the line is held back
    int64_t out = n - lk->lookahead;
    uint32_t(*out_words)[4] = lk->hist[(out < 0 ? 0 : out) % HIST];
    if (lk->lookahead > 0) {
        for (int i = 0; i < 32; i++)
            rx[i] = 0;
        for (int l = 0; l < LANES && out >= 0; l++)
            for (int b = 0; b < LANE_W; b++) {
                int bit = LANE_W * l + b;
                rx[bit >> 5] |= ((out_words[l][b >> 5] >> (b & 31)) & 1u) << (bit & 31);
            }
    }
    lk->calls++;
    if (getenv("BD_MODEL_DUMP") && n < atoi(getenv("BD_MODEL_DUMP"))) {
        printf("lanes dir %d call %lld:", dir, (long long)n);
        for (int l = 0; l < LANES; l++)
            printf(" %08x%08x%08x%08x", words[l][3], words[l][2], words[l][1], words[l][0]);
        printf("\n");
    }

    // Find the first marker on every lane; lanes may start their codeword share a few bits apart
    if (!lk->synced) {
        int all = 1;
        for (int l = 0; l < LANES; l++) {
            for (int b = 0; b < LANE_W && lk->found[l] < 0; b++) {
                lk->search[l] = (lk->search[l] >> 1) | ((uint64_t)((words[l][b >> 5] >> (b & 31)) & 1) << 63);
                if (lk->search[l] == MK_FIXED)
                    lk->found[l] = LANE_W * n + b - 63;
            }
            all &= lk->found[l] >= 0;
        }
        if (!all)
            return;
        lk->base = lk->found[0];
        for (int l = 0; l < LANES; l++) {
            lk->lane_base[l] = lk->found[l];
            if (lk->found[l] > lk->base)
                lk->base = lk->found[l];
        }
        if (lk->base - lk->found[0] > 100 || lk->found[0] - lk->base > 100) {
            for (int l = 0; l < LANES; l++)
                lk->found[l] = -1;
            return;
        }
        lk->synced = 1;
        lk->next_cw = 0;
        lk->made_cw = 0;
        printf("model dir %d: codeword boundary found in cycle %lld at lane bits", dir,
               (long long)(links[0].tx_period > 0 ? now / links[0].tx_period : 0));
        for (int l = 0; l < LANES; l++)
            printf(" %lld", (long long)lk->lane_base[l]);
        printf("\n");
        return;
    }

    // Apply symbol errors to the bits of the call that leaves now
    int64_t first = LANE_W * out;
    for (int b = 0; b < LANE_W && out >= 0; b++)
      for (int l = 0; l < LANES; l++) {
        int64_t pos = first + b;
        int64_t rel = pos - lk->lane_base[l];
        if (rel < 0)
            continue;
        int64_t k = rel / CW_LANE_BITS;
        int in_cw = (int)(rel % CW_LANE_BITS);
        make_upto(lk, k);
        if (k == 0)
            continue;
        struct codeword *cw = cw_slot(lk, k);
        {
            int s = LANES * (in_cw / 10) + l;
            int flip;
            if (cw->errors < 0)
                flip = (int)((out_words[l][b >> 5] >> (b & 31)) & 1);
            else
                flip = (cw->err[s] >> (in_cw % 10)) & 1;
            if (flip) {
                int bit = LANE_W * l + b;
                rx[bit >> 5] ^= 1u << (bit & 31);
            }
        }
    }

    // Judge every codeword whose last bit has passed
    while (lk->synced && lk->base + CW_LANE_BITS * (lk->next_cw + 1) <= LANE_W * (n + 1)) {
        make_upto(lk, lk->next_cw);
        complete_codeword(lk, dir, lk->next_cw);
        lk->next_cw++;
    }
}

// A frame that starts against a low credit gate never reaches the retry unit, so it is neither sent nor counted
// in the TX bank. The testbench gives one decision for each start, in bus order, before the start's segments.
void bd_model_tx_gate(int dir, int drop)
{
    struct link *lk = &links[dir];
    if (lk->gate_tail - lk->gate_head >= 16) {
        report(lk, dir, "credit gate decisions overflow");
        lk->tx_errors++;
        return;
    }
    lk->gate_drop[lk->gate_tail++ % 16] = drop;
}

// Client TX segments in bus order
void bd_model_tx_seg(int dir, int sop, int eop, int err, int cls, int nbytes, const svBitVecVal *data, long long now)
{
    struct link *lk = &links[dir];
    if (sop) {
        lk->tx_len = 0;
        lk->tx_cls = cls;
        lk->tx_err = 0;
        lk->tx_time = now;
        lk->tx_discard = 0;
        if (lk->gate_head < lk->gate_tail && lk->gate_drop[lk->gate_head++ % 16]) {
            lk->tx_discard = 1;
            lk->gate_drops++;
        }
    }
    if (lk->tx_discard)
        return;
    for (int i = 0; i < nbytes && lk->tx_len < FRAME_MAX + 32; i++)
        lk->tx_buf[lk->tx_len++] = (unsigned char)(data[i >> 2] >> (8 * (i & 3)));
    lk->tx_err |= err;
    if (eop) {
        struct client_frame *cf = &lk->client[lk->nclient % MAX_FRAMES];
        free(cf->bytes);
        cf->bytes = (unsigned char *)malloc((size_t)lk->tx_len + 1);
        memcpy(cf->bytes, lk->tx_buf, (size_t)lk->tx_len);
        cf->len = lk->tx_len;
        cf->cls = lk->tx_cls;
        cf->err = lk->tx_err;
        cf->time = lk->tx_time;
        cf->header_call = -1;
        lk->nclient++;
        int oversize = lk->tx_len > FRAME_MAX - 4;
        int line_len = oversize ? FRAME_MAX : (lk->tx_len < 60 ? 60 : lk->tx_len) + 4;
        count_frame(lk->tx_stat, lk->tx_err ? ST_ERROR : oversize ? ST_LENGTH : ST_OK, line_len);
    }
}

static void write_pcap(struct link *lk, const unsigned char *bytes, int len, long long now)
{
    if (!lk->pcap)
        return;
    uint32_t rec[4];
    int64_t ns = now / 1000000;
    rec[0] = (uint32_t)(ns / 1000000000);
    rec[1] = (uint32_t)(ns % 1000000000);
    rec[2] = (uint32_t)len;
    rec[3] = (uint32_t)len;
    fwrite(rec, sizeof(rec), 1, lk->pcap);
    fwrite(bytes, 1, (size_t)len, lk->pcap);
}

int bd_model_pcap_write(int dir, const char *path)
{
    struct link *lk = &links[dir];
    if (lk->pcap)
        fclose(lk->pcap);
    lk->pcap = fopen(path, "wb");
    if (!lk->pcap)
        return -1;
    uint32_t head[6] = {0xA1B23C4D, 0x00040002, 0, 0, 65535, 1};
    fwrite(head, sizeof(head), 1, lk->pcap);
    return 0;
}

void bd_model_pcap_close(void)
{
    for (int d = 0; d < 2; d++)
        if (links[d].pcap) {
            fclose(links[d].pcap);
            links[d].pcap = NULL;
        }
}

static void add_latency(struct latency_group *g, int lat, int errors)
{
    if (!g->count || lat < g->min) {
        g->min = lat;
        g->min_errors = errors;
    }
    if (!g->count || lat > g->max) {
        g->max = lat;
        g->max_errors = errors;
    }
    g->count++;
}

// Take one latency sample into its error class and its group. A codeword's last byte can wait on the
// client bus for the next word of its frame, which comes one beat slot later when a marker beat
// follows, so the group key holds the codeword phase, the byte position, whether a marker codeword
// follows and whether the frame ends in the codeword. The error count is not in the key, so a latency
// that depends on it shows as a spread. A sample taken right after a bus cycle with two frame starts,
// two ends or eight segments is left out of the groups, because its segment may have waited behind
// other frames, which the bus rules require.
static void add_sample(struct link *lk, int64_t k, int position, int flag_a, int flag_b, int busy, int64_t t)
{
    struct codeword *cw = cw_slot(lk, k);
    int lat = (int)((t - cw->lane_time + lk->rx_period - 1) / lk->rx_period);
    int bucket = cw->uncorrectable ? 2 : cw->errors ? 1 : 0;
    add_latency(&lk->lat_bucket[bucket], lat, cw->errors);

    // The FEC path alone holds a codeword for longer than the bypass limit of 24 cycles, so the latency tells the
    // mode that delivered the codeword. Only frame ends are taken, because any other byte can wait for the next
    // word of its frame across the gap of a switch.
    if ((position == BD_RS_K || flag_b) && k > lk->last_end_cw) {
        lk->last_end_cw = k;
        lk->last_end_lat = lat;
    }
    if (position == BD_RS_K || flag_b)
        trace((int)(lk - links), t, "frame end of codeword %lld after %d cycles", (long long)k, lat);
    if (lk->step_armed && (position == BD_RS_K || flag_b)) {
        int64_t old_last = lk->step_old_last;
        int64_t new_first = lk->step_new_first;
        int old_mode = (lat <= 24) == lk->step_old_bypass;

        // Codewords before the switch marker leave in the old mode and the marker codeword and later ones in the new
        if (lk->switch_marker >= 0 && old_mode != (k < lk->switch_marker)) {
            lk->step_wrong++;
            printf("model: codeword %lld ends a frame after %d cycles, in the %s mode, with the switch at marker codeword %lld\n",
                   (long long)k, lat, old_mode ? "old" : "new", (long long)lk->switch_marker);
        }
        if (old_mode) {
            if (k > lk->step_old_last)
                lk->step_old_last = k;
            if (lat > lk->step_old_max)
                lk->step_old_max = lat;
        } else {
            if (lk->step_new_first < 0 || k < lk->step_new_first)
                lk->step_new_first = k;
            if (lat > lk->step_new_max)
                lk->step_new_max = lat;
        }
        if (lk->step_old_last != old_last || lk->step_new_first != new_first)
            lk->step_marker_found = step_marker(lk);
    }
    if (lat > lk->lat_max)
        lk->lat_max = lat;
    if (busy)
        return;
    struct latency_group *g = &lk->lat_group[k % 25][position][flag_a][flag_b];
    add_latency(g, lat, cw->errors);
    if (g->max - g->min > lk->lat_spread) {
        lk->lat_spread = g->max - g->min;
        printf("model: latency spread %d cycles at phase %d position %d (%d %d): %d cycles with %d errors, "
               "%d cycles with %d errors\n",
               lk->lat_spread, (int)(k % 25), position, flag_a, flag_b, g->min, g->min_errors, g->max,
               g->max_errors);
    }
}

// Latency of every codeword whose last frame byte this delivery carries, and of every codeword whose
// first data beat holds the end of this frame. An uncorrectable codeword delivers no byte, so its
// sample is the poisoned end of the frame that it cuts, taken beside clean ends in a first data beat.
static void measure_latency(struct link *lk, int uid, int len, int status, int64_t cut_cw)
{
    if (lk->rx_period <= 0 || len <= 0)
        return;
    int last_seg = (len - 1) / 16;
    int64_t lo = lk->next_cw - CW_RING + 1;
    for (int64_t k = lo < 1 ? 1 : lo; k < lk->next_cw; k++) {
        struct codeword *cw = cw_slot(lk, k);
        if (cw->index != k)
            continue;
        if (status == ST_OK && cw->head_frame == uid)
            add_sample(lk, k, BD_RS_K, cw->marker, 0, lk->rx_seg_busy[last_seg], lk->rx_seg_time[last_seg]);
        if (cw->last_frame != uid || cw->last_byte >= len || cw->uncorrectable)
            continue;
        struct codeword *next = cw_slot(lk, k + 1);
        int marker_next = next->index == k + 1 && next->marker;
        int ends = cw->term_frame == uid;
        int seg = cw->last_byte / 16;
        add_sample(lk, k, cw->last_symbol, marker_next, ends, lk->rx_seg_busy[seg], lk->rx_seg_time[seg]);
    }
    if (status == ST_POISON && cut_cw > 0 && cut_cw >= lo && cut_cw < lk->next_cw &&
        cw_slot(lk, cut_cw)->index == cut_cw)
        add_sample(lk, cut_cw, BD_RS_K, cw_slot(lk, cut_cw)->marker, 0, lk->rx_seg_busy[last_seg],
                   lk->rx_seg_time[last_seg]);
}

// Start the latency figures again, for a new part of a test
void bd_model_latency_reset(int dir)
{
    struct link *lk = &links[dir];
    memset(lk->lat_bucket, 0, sizeof(lk->lat_bucket));
    memset(lk->lat_group, 0, sizeof(lk->lat_group));
    for (int b = 0; b < 3; b++)
        lk->lat_bucket[b].min = 1 << 30;
    lk->lat_max = 0;
    lk->lat_spread = 0;
}

// Lane bit at which codeword 0 starts its share of a lane at the receiver
static int64_t rx_share_start(struct link *lk, int lane)
{
    return lk->lane_base[lane] + lk->delay_bits[lane];
}

static int64_t rx_latest_start(struct link *lk)
{
    int64_t latest = rx_share_start(lk, 0);
    for (int l = 1; l < LANES; l++)
        if (rx_share_start(lk, l) > latest)
            latest = rx_share_start(lk, l);
    return latest;
}

// Whole cycles by which a lane's codeword share starts ahead of the latest lane's share at the receiver. A lead of up
// to 62 bits rounds to 0, because the receiver cannot tell the sender's lane phase from skew.
static int64_t rx_lane_skew(struct link *lk, int lane)
{
    return (rx_latest_start(lk) - rx_share_start(lk, lane) + LANE_W / 2) / LANE_W;
}

// Lane bit of a bit of the header symbol on lane_rx of its own lane
static int64_t rx_header_bit(struct link *lk, const struct line_frame *lf, int bit)
{
    return lf->header_call + bit + lk->delay_bits[lf->header_lane];
}

// Call after whose lane word that bit is on lane_rx
static int64_t rx_word_call(struct link *lk, const struct line_frame *lf, int bit)
{
    return rx_header_bit(lk, lf, bit) / LANE_W + 1;
}

// Call whose counter the RX stamp takes: that of the lane word, later by the lane's skew
static int64_t rx_header_call(struct link *lk, const struct line_frame *lf, int bit)
{
    return rx_word_call(lk, lf, bit) + rx_lane_skew(lk, lf->header_lane);
}

// RX stamp less the arrival cycle, in stamp units
static void check_rx_time(struct link *lk, struct line_frame *lf, int status);

static void record_rx_stamp(struct link *lk, struct line_frame *lf, int status)
{
    if (!lk->rx_stamp_valid || lf->header_call < 0)
        return;
    check_rx_time(lk, lf, status);
    for (int last = 0; last < 2; last++) {
        int64_t value = lk->rx_stamp - (int64_t)TIME_INCR * rx_header_call(lk, lf, 9 * last);
        if (!lk->stamp_rx_count || value < lk->stamp_rx_min[last])
            lk->stamp_rx_min[last] = value;
        if (!lk->stamp_rx_count || value > lk->stamp_rx_max[last])
            lk->stamp_rx_max[last] = value;
    }
    lk->stamp_rx_count++;
}

static void delivered(struct link *lk, struct line_frame *lf, int len, int status)
{
    // Take latency only from a delivery that holds the frame's own bytes, because a frame with a bad
    // status is matched to the next damaged line frame, which need not be the one it came from
    const unsigned char *bytes = lf->rx_bytes ? lf->rx_bytes : lf->bytes;
    lf->delivered = 1;
    if (lf->fault_cut) {
        lk->fault_cut_delivered++;
        lk->fault_cut_error += status == ST_ERROR;
    }
    if (len <= lf->len && !memcmp(bytes, lk->rx_buf, (size_t)len))
        measure_latency(lk, lk->rx_ptr, len, status, lf->cut_cw);
    record_rx_stamp(lk, lf, status);
    lk->rx_ptr++;
}

// Match one delivered frame against the line frames
static void check_rx_frame(struct link *lk, int dir, int status, int retry)
{
    char text[200];
    int len = lk->rx_len;
    while (lk->rx_ptr < lk->nframes) {
        struct line_frame *lf = &lk->frames[lk->rx_ptr % MAX_FRAMES];
        const unsigned char *bytes = lf->rx_bytes ? lf->rx_bytes : lf->bytes;
        int want = expected_status(bytes, lf->len, lf->end);
        int same = lf->len == len && !memcmp(bytes, lk->rx_buf, (size_t)len) && lf->cls == lk->rx_cls;
        if (lf->fate == FATE_LOST && !(status == ST_OK && same)) {
            lk->switch_lost++;
            lk->rx_lost++;
            lk->rx_ptr++;
            continue;
        }
        if (lf->fate == FATE_POISON) {
            if (status == ST_POISON && len <= lf->len && !memcmp(bytes, lk->rx_buf, (size_t)len)) {
                lk->switch_poisoned++;
                lk->rx_bad_status++;
            } else {
                snprintf(text, sizeof(text), "line frame %d cut by a bypass switch delivered as %d bytes status %d, expected poisoned",
                         lk->rx_ptr, len, status);
                report(lk, dir, text);
                lk->rx_errors++;
            }
            delivered(lk, lf, len, status);
            return;
        }
        if (lf->damaged || lf->garbled) {
            if (status == ST_OK && same && want == ST_OK && !lf->damaged) {
                lk->rx_ok++;
                delivered(lk, lf, len, status);
                return;
            }
            if (status == ST_OK && same) {
                snprintf(text, sizeof(text), "line frame %d hit by an uncorrectable codeword delivered as OK", lk->rx_ptr);
                report(lk, dir, text);
                lk->rx_errors++;
                delivered(lk, lf, len, status);
                return;
            }
            if (status != ST_OK) {
                int allowed = lf->garbled || status == ST_POISON || (retry && status == ST_RETRY);
                if (!allowed) {
                    snprintf(text, sizeof(text), "damaged line frame %d delivered with status %d, expected poisoned",
                             lk->rx_ptr, status);
                    report(lk, dir, text);
                    lk->rx_errors++;
                } else {
                    lk->rx_bad_status++;
                }
                delivered(lk, lf, len, status);
                return;
            }

            // A damaged frame may be lost whole
            lk->lost_start_symbol = lf->start_symbol;
            lk->rx_ptr++;
            lk->rx_lost++;
            continue;
        }
        if (!same || status != want) {
            if (status != ST_OK && lk->garble) {
                lk->garbled_events++;
                return;
            }
            snprintf(text, sizeof(text), "line frame %d (%d bytes, status %d, class %d) delivered as %d bytes status %d class %d",
                     lk->rx_ptr, lf->len, want, lf->cls, len, status, lk->rx_cls);
            report(lk, dir, text);
            lk->rx_errors++;
        } else if (status == ST_OK) {
            lk->rx_ok++;
        } else {
            lk->rx_bad_status++;
        }
        delivered(lk, lf, len, status);
        return;
    }
    if (status != ST_OK && lk->garble) {
        lk->garbled_events++;
        return;
    }

    // A damaged frame can end poisoned before the transmitter has sent its last word
    if (status != ST_OK && lk->in_frame && (lk->frame_damaged || lk->frame_garbled) &&
        (lk->frame_fate != FATE_LOST || lk->frame_garbled)) {
        if (lk->frame_fate == FATE_POISON &&
            (status != ST_POISON || lk->rx_early > 0 || len > lk->frame_len ||
             memcmp(lk->frame_flipped ? lk->frame_rx_buf : lk->frame_buf, lk->rx_buf, (size_t)len))) {
            snprintf(text, sizeof(text), "line frame %d cut by a bypass switch delivered early as %d bytes status %d, expected poisoned",
                     lk->nframes, len, status);
            report(lk, dir, text);
            lk->rx_errors++;
        }
        lk->switch_poisoned += lk->frame_fate == FATE_POISON && lk->rx_early == 0;
        if (lk->rx_early++ == 0) {
            lk->rx_bad_status++;
            if (len <= lk->frame_len &&
                !memcmp(lk->frame_flipped ? lk->frame_rx_buf : lk->frame_buf, lk->rx_buf, (size_t)len))
                measure_latency(lk, -2, len, status, lk->frame_cut_cw);
            return;
        }
        snprintf(text, sizeof(text), "damaged line frame %d delivered in %d parts, the last of %d bytes status %d",
                 lk->nframes, lk->rx_early, len, status);
        report(lk, dir, text);
        lk->rx_errors++;
        return;
    }
    snprintf(text, sizeof(text), "delivered frame of %d bytes status %d that was never on the line", len, status);
    report(lk, dir, text);
    lk->rx_errors++;
}

// Each client frame reaches the partner client once and in order while the link stays up
static void client_order(struct link *lk, int dir, struct line_frame *lf)
{
    char text[200];
    if (lf->client < 0)
        return;
    if (lf->client != lk->delivered_client + 1) {
        if (lk->session_jump && lf->client > lk->delivered_client) {
            lk->skipped_at_drop += lf->client - lk->delivered_client - 1;
        } else {
            snprintf(text, sizeof(text), "client frame %lld delivered after client frame %lld",
                     (long long)lf->client, (long long)lk->delivered_client);
            report(lk, dir, text);
            lk->order_errors++;
        }
    }
    lk->session_jump = 0;
    if (lf->client > lk->delivered_client)
        lk->delivered_client = lf->client;
    lk->delivered_count++;

    // Pair the RX stamp with the TX stamp of the same transmission
    if (lk->rx_stamp_valid && lf->client < MAX_FRAMES) {
        if (lk->rx_stamp_replay >= 0 && lk->rx_stamp_replay != lf->replay)
            lk->stamp_replay_errors++;
        if (!lk->tx_stamp_copy_valid[lf->client][lf->replay]) {
            lk->stamp_unpaired++;
        } else {
            int64_t diff = lk->rx_stamp - lk->tx_stamp_copy[lf->client][lf->replay];
            if (!lk->stamp_pairs || diff < lk->stamp_pair_min)
                lk->stamp_pair_min = diff;
            if (!lk->stamp_pairs || diff > lk->stamp_pair_max)
                lk->stamp_pair_max = diff;
            lk->stamp_pairs++;
            lk->stamp_replayed += lf->replay != 0;
        }
    }
}

// A later undamaged copy of the same frame, taken in sequence, is still to be delivered
static int replay_waits(struct link *lk, const struct line_frame *lf)
{
    for (int i = lk->rx_ptr + 1; i < lk->nframes; i++) {
        const struct line_frame *later = &lk->frames[i % MAX_FRAMES];
        if (!later->delivered && later->seq == lf->seq && later->action == ACT_ACCEPT && !later->damaged &&
            !later->garbled)
            return 1;
    }
    return 0;
}

// Match one delivered frame against the line frames with retry on
static void check_rx_retry(struct link *lk, int dir, int status)
{
    char text[200];
    int len = lk->rx_len;
    while (lk->rx_ptr < lk->nframes) {
        struct line_frame *lf = &lk->frames[lk->rx_ptr % MAX_FRAMES];
        if (lf->action == ACT_DUP || lf->action == ACT_FUTURE || lf->action == ACT_DOWN) {
            lk->rx_ptr++;
            continue;
        }

        // The receiver never sees a START in an uncorrectable codeword, and a frame poisoned before its first
        // byte ends empty, which is not delivered
        if (lf->damaged && lf->damage_bytes == 0 && !lf->garbled) {
            lk->rx_ptr++;
            lk->rx_lost++;
            continue;
        }
        const unsigned char *bytes = lf->rx_bytes ? lf->rx_bytes : lf->bytes;
        int want = expected_status(bytes, lf->len, lf->end);
        int same = lf->len == len && !memcmp(bytes, lk->rx_buf, (size_t)len) && lf->cls == lk->rx_cls;
        if (lf->damaged || lf->garbled || lf->action == ACT_UNKNOWN) {
            if (status == ST_OK && same && want == ST_OK && !lf->damaged) {
                lk->rx_ok++;
                client_order(lk, dir, lf);
                delivered(lk, lf, len, status);
                return;
            }
            // A damaged copy may be lost whole, for example when its START or first data word was in the
            // uncorrectable codeword, and then its clean replay is the frame delivered
            if (status == ST_OK && same && replay_waits(lk, lf)) {
                lk->rx_ptr++;
                lk->rx_lost++;
                continue;
            }
            if (status == ST_OK && same) {
                snprintf(text, sizeof(text), "line frame %d hit by an uncorrectable codeword delivered as OK", lk->rx_ptr);
                report(lk, dir, text);
                lk->rx_errors++;
                delivered(lk, lf, len, status);
                return;
            }
            if (status != ST_OK) {
                if (status != ST_RETRY && !lf->garbled && !(lf->action == ACT_PLAIN && status == ST_POISON)) {
                    snprintf(text, sizeof(text), "damaged line frame %d delivered with status %d, expected RETRY",
                             lk->rx_ptr, status);
                    report(lk, dir, text);
                    lk->rx_errors++;
                } else {
                    lk->rx_bad_status++;
                    lk->rx_retry += status == ST_RETRY;
                }
                delivered(lk, lf, len, status);
                return;
            }
            lk->rx_ptr++;
            lk->rx_lost++;
            continue;
        }

        // An accepted frame ends in sequence (OK, ERROR) or is retried
        int expect = want == ST_OK || want == ST_ERROR || lf->action == ACT_PLAIN ? want : ST_RETRY;
        if (!same || status != expect) {
            if (status != ST_OK && lk->garble) {
                lk->garbled_events++;
                return;
            }
            snprintf(text, sizeof(text), "line frame %d (sequence number %d, %d bytes, status %d) delivered as %d bytes status %d",
                     lk->rx_ptr, lf->seq, lf->len, expect, len, status);
            report(lk, dir, text);
            lk->rx_errors++;
        } else if (status == ST_RETRY) {
            lk->rx_bad_status++;
            lk->rx_retry++;
        } else {
            lk->rx_ok += status == ST_OK;
            lk->rx_bad_status += status != ST_OK;
            client_order(lk, dir, lf);
        }
        delivered(lk, lf, len, status);
        return;
    }
    if (status != ST_OK && lk->garble) {
        lk->garbled_events++;
        return;
    }

    // A damaged frame can end before the transmitter has sent its last word
    if (status == ST_RETRY && lk->in_frame && (lk->frame_damaged || lk->frame_garbled) &&
        lk->frame_action != ACT_DUP && lk->frame_action != ACT_FUTURE && lk->frame_action != ACT_DOWN) {
        if (lk->rx_early++ == 0) {
            lk->rx_bad_status++;
            lk->rx_retry++;
            return;
        }
    }
    snprintf(text, sizeof(text), "delivered frame of %d bytes status %d that the receiver must not deliver", len, status);
    report(lk, dir, text);
    lk->rx_errors++;
}


// Time counter of each port as the testbench models it, one entry per core cycle
#define TIME_RING 65536
#define TIME_EVENTS 256
#define TIME_NEAR 64

struct time_track {
    int64_t fs[TIME_RING];
    uint64_t low[TIME_RING];
    uint16_t high[TIME_RING];
    int64_t cycles;
    int64_t event_cycle[TIME_EVENTS];
    int event_load[TIME_EVENTS];
    uint32_t event_old[TIME_EVENTS];
    uint32_t event_new[TIME_EVENTS];
    int events;
};

// Exact stamp checks of one direction, for the first-bit and the last-bit reading of the header symbol
struct stamp_check {
    uint16_t tx_high[MAX_FRAMES];
    char tx_done[MAX_FRAMES];
    int64_t tx_count;
    int64_t tx_bad[2];
    int64_t tx_near;
    int64_t rx_count;
    int64_t rx_bad[2];
    int64_t rx_early;
    int64_t rx_near;
    int64_t rx_load[2];
    int64_t rx_load_bad[2];
    int64_t rx_load_step[2];
    int64_t rx_straddle;
    int64_t rx_straddle_bad;
    int64_t k_min;
    int64_t k_max;
    int64_t unmapped;
    int reports;
};

static struct time_track time_ports[2];
static struct stamp_check stamp_checks[2];
static int time_checking;
static uint16_t rx_stamp_high[2];
static int64_t rx_stamp_fs[2];

// The receiving port was reset in a frame
void bd_model_rx_abort(int dir)
{
    links[dir].rx_active = 0;
}

void bd_model_rx_stamp(int dir, long long stamp, int high, long long now)
{
    rx_stamp_high[dir] = (uint16_t)high;
    rx_stamp_fs[dir] = now;
    links[dir].rx_stamp = stamp;
    links[dir].rx_stamp_valid = 2;
    links[dir].rx_stamp_replay = -1;
}

void bd_model_rx_stamp_replay(int dir, int replay)
{
    links[dir].rx_stamp_replay = replay;
}

void bd_model_tx_stamp_copy(int dir, int tag, int replay, long long stamp)
{
    struct link *lk = &links[dir];
    if (tag < 0 || tag >= MAX_FRAMES)
        return;
    lk->tx_stamp_copy[tag][replay & 3] = stamp;
    lk->tx_stamp_copy_valid[tag][replay & 3] = 1;
}

void bd_model_tx_stamp(int dir, int tag, long long stamp, int high)
{
    struct link *lk = &links[dir];
    if (tag < 0 || tag >= MAX_FRAMES)
        return;
    lk->tx_stamps[tag] = stamp;
    lk->tx_stamp_valid[tag] = 1;
    stamp_checks[dir].tx_high[tag] = (uint16_t)high;
    check_tx_time(dir, tag);
}

// Time counter value of the cycle ending at one clock edge of a port
void bd_model_time(int port, long long now, long long low, int high)
{
    struct time_track *tt = &time_ports[port & 1];
    int64_t i = tt->cycles % TIME_RING;
    tt->fs[i] = now;
    tt->low[i] = (uint64_t)low;
    tt->high[i] = (uint16_t)high;
    tt->cycles++;
}

// A TIME_INCR write or a load in the sample cycle that ends at this edge
void bd_model_time_event(int port, long long now, int load, int old_incr, int new_incr)
{
    struct time_track *tt = &time_ports[port & 1];
    if (tt->events >= TIME_EVENTS || tt->cycles == 0 || tt->fs[(tt->cycles - 1) % TIME_RING] != now)
        return;
    tt->event_cycle[tt->events] = tt->cycles - 1;
    tt->event_load[tt->events] = load;
    tt->event_old[tt->events] = (uint32_t)old_incr;
    tt->event_new[tt->events] = (uint32_t)new_incr;
    tt->events++;
}

void bd_model_time_check(int on)
{
    time_checking = on;
    for (int d = 0; d < 2; d++) {
        memset(&stamp_checks[d], 0, sizeof(stamp_checks[d]));
        stamp_checks[d].k_min = INT64_MAX;
        stamp_checks[d].k_max = INT64_MIN;
    }
}

// Cycle whose ending edge is nearest to a time, extrapolated past the last edge; -1 when out of the ring
static int64_t time_cycle(int port, int64_t fs)
{
    struct time_track *tt = &time_ports[port];
    int64_t period = links[port].tx_period;
    if (tt->cycles == 0 || period <= 0)
        return -1;
    int64_t last = tt->cycles - 1;
    int64_t first = tt->cycles > TIME_RING ? tt->cycles - TIME_RING : 0;
    int64_t last_fs = tt->fs[last % TIME_RING];
    if (fs >= last_fs)
        return last + (fs - last_fs + period / 2) / period;
    if (fs < tt->fs[first % TIME_RING] - period / 2)
        return -1;
    int64_t lo = first, hi = last;
    while (hi - lo > 1) {
        int64_t mid = (lo + hi) / 2;
        if (tt->fs[mid % TIME_RING] <= fs)
            lo = mid;
        else
            hi = mid;
    }
    return fs - tt->fs[lo % TIME_RING] <= tt->fs[hi % TIME_RING] - fs ? lo : hi;
}

static int time_value(int port, int64_t cycle, unsigned __int128 *value)
{
    struct time_track *tt = &time_ports[port];
    if (cycle < 0 || cycle >= tt->cycles || tt->cycles - cycle > TIME_RING)
        return 0;
    *value = (unsigned __int128)tt->high[cycle % TIME_RING] << 64 | tt->low[cycle % TIME_RING];
    return 1;
}

// Stamp less expected value, as a signed 80-bit difference
static int64_t time_error(unsigned __int128 stamp, unsigned __int128 expected)
{
    unsigned __int128 mask = ((unsigned __int128)1 << 80) - 1;
    unsigned __int128 diff = (stamp - expected) & mask;
    int negative = (int)(diff >> 79);
    unsigned __int128 size = negative ? mask + 1 - diff : diff;

    // Saturate, because a difference past 2^63 fails every check anyway
    int64_t bounded = size > (unsigned __int128)INT64_MAX ? INT64_MAX : (int64_t)size;
    return negative ? -bounded : bounded;
}

static void stamp_report(int dir, const char *format, ...)
{
    struct stamp_check *sc = &stamp_checks[dir];
    if (sc->reports++ >= MAX_REPORTS)
        return;
    va_list args;
    va_start(args, format);
    printf("model dir %d: ", dir);
    vprintf(format, args);
    printf("\n");
    va_end(args);
}

// Whether a cycle lies in the first TIME_NEAR cycles after a write or load on a port
static int near_event(int port, int64_t cycle)
{
    struct time_track *tt = &time_ports[port];
    for (int i = 0; i < tt->events; i++)
        if (cycle > tt->event_cycle[i] && cycle <= tt->event_cycle[i] + TIME_NEAR)
            return 1;
    return 0;
}

// First cycle whose ending edge comes after a time, extrapolated past the last edge; -1 when out of the ring
static int64_t time_cycle_after(int port, int64_t fs)
{
    struct time_track *tt = &time_ports[port];
    int64_t period = links[port].tx_period;
    if (tt->cycles == 0 || period <= 0)
        return -1;
    int64_t last = tt->cycles - 1;
    int64_t first = tt->cycles > TIME_RING ? tt->cycles - TIME_RING : 0;
    int64_t last_fs = tt->fs[last % TIME_RING];
    if (fs >= last_fs)
        return last + (fs - last_fs) / period + 1;
    if (fs < tt->fs[first % TIME_RING])
        return -1;
    int64_t lo = first, hi = last;
    while (hi - lo > 1) {
        int64_t mid = (lo + hi) / 2;
        if (tt->fs[mid % TIME_RING] <= fs)
            lo = mid;
        else
            hi = mid;
    }
    return hi;
}

// The TX stamp is the counter of the cycle in which the header symbol is on the sending port's lanes
static void check_tx_time(int dir, int64_t index)
{
    struct link *lk = &links[dir];
    struct stamp_check *sc = &stamp_checks[dir];
    if (!time_checking || lk->retry || index < 0 || index >= MAX_FRAMES || index >= lk->nclient ||
        sc->tx_done[index] || !lk->tx_stamp_valid[index] || lk->client[index].header_call < 0)
        return;
    sc->tx_done[index] = 1;
    sc->tx_count++;
    unsigned __int128 stamp = (unsigned __int128)sc->tx_high[index] << 64 | (uint64_t)lk->tx_stamps[index];
    unsigned __int128 expected[2];
    int64_t cycle[2];
    int bad[2];
    int near = 0;
    for (int last = 0; last < 2; last++) {
        int64_t call = (lk->client[index].header_call + 9 * last) / LANE_W;
        cycle[last] = lk->calls - call < HIST ? time_cycle(dir, lk->call_time[call % HIST]) : -1;
        if (!time_value(dir, cycle[last], &expected[last])) {
            sc->unmapped++;
            sc->tx_bad[last]++;
            return;
        }
        near |= near_event(dir, cycle[last]);
        bad[last] = stamp != expected[last];
        sc->tx_bad[last] += bad[last];
    }
    sc->tx_near += near;

    // Report a stamp that the first bit of the header symbol does not explain
    if (bad[0])
        stamp_report(dir, "TX stamp of frame %lld, header symbol in cycles %lld and %lld: expected %04x_%016llx, seen "
                     "%04x_%016llx, error %lld", (long long)index, (long long)cycle[0], (long long)cycle[1],
                     (unsigned)(expected[0] >> 64), (unsigned long long)expected[0], (unsigned)(stamp >> 64),
                     (unsigned long long)stamp, (long long)time_error(stamp, expected[0]));
}

// Step of a load in cycle t: L - T(t) - I(t) modulo 2^80, with the loaded value L = T(t+1)
static int load_step(int port, int event, unsigned __int128 *step)
{
    struct time_track *tt = &time_ports[port];
    unsigned __int128 before, after;
    int64_t t = tt->event_cycle[event];
    if (!time_value(port, t, &before) || !time_value(port, t + 1, &after))
        return 0;
    *step = (after - before - tt->event_old[event]) & (((unsigned __int128)1 << 80) - 1);
    return 1;
}

// Exact RX stamps by the lane of the header symbol, and those whose symbol its lane splits over two words
struct rx_phase_tally {
    int64_t checked[LANES];
    int64_t bad[LANES];
    int64_t split[LANES];
    int64_t split_bad[LANES];
};

static struct rx_phase_tally rx_phase[2];

static void rx_phase_count(int dir, struct link *lk, const struct line_frame *lf, int bad)
{
    struct rx_phase_tally *tally = &rx_phase[dir];
    int lane = lf->header_lane;
    int split = rx_word_call(lk, lf, 0) != rx_word_call(lk, lf, 9);
    tally->checked[lane]++;
    tally->bad[lane] += bad;
    tally->split[lane] += split;
    tally->split_bad[lane] += split && bad;
}

// Tally of one lane, or of all lanes for lane -1: 0 checked, 1 wrong, 2 split, 3 split and wrong
long long bd_model_rx_phase(int dir, int kind, int lane)
{
    struct rx_phase_tally *tally = &rx_phase[dir & 1];
    int64_t *counts[4] = {tally->checked, tally->bad, tally->split, tally->split_bad};
    long long sum = 0;
    if (kind < 0 || kind > 3)
        return -1;
    for (int l = 0; l < LANES; l++)
        if (lane < 0 || lane == l)
            sum += counts[kind][l];
    return sum;
}

// Clear the tally and let the stamp reports start again, so that every run shows its own first cases
void bd_model_rx_phase_clear(int dir)
{
    memset(&rx_phase[dir & 1], 0, sizeof(rx_phase[0]));
    stamp_checks[dir & 1].reports = 0;
}

// Start of a lane's codeword share less that of lane 0 at the sender, in bits, or at the receiver with at_rx set.
// Both are -1,000,000 until the model has found the codeword boundary.
long long bd_model_share_start(int dir, int lane, int at_rx)
{
    struct link *lk = &links[dir & 1];
    if (!lk->synced || lane < 0 || lane >= LANES)
        return -1000000;
    if (at_rx)
        return rx_share_start(lk, lane) - rx_share_start(lk, 0);
    return lk->lane_base[lane] - lk->lane_base[0];
}

// The RX stamp is the counter of the receiving port's cycle in which the lane word with the first bit of the header
// symbol arrived on its own lane, later by that lane's skew in whole cycles. The arrival cycle is the core cycle that
// holds the RX clock edge that puts the lane word on lane_rx. With retry on only frames delivered OK are checked,
// because a frame that ends with RETRY comes again.
// A stamp given from cycle t+8 of a TIME_INCR write in cycle t, for a frame that arrived in or before cycle t, has no
// exact value; it must differ from the exact value by k times the change of increment, with |k| at most the cycles
// from arrival to the stamp. A stamp given after a load in cycle t, for a frame that arrived in or before cycle t, is
// either exact or larger by the step of the load.
static void check_rx_time(struct link *lk, struct line_frame *lf, int status)
{
    int dir = (int)(lk - links);
    int port = 1 - dir;
    struct stamp_check *sc = &stamp_checks[dir];
    struct time_track *tt = &time_ports[port];
    if (!time_checking || (lk->retry && status != ST_OK))
        return;
    sc->rx_count++;
    unsigned __int128 stamp = (unsigned __int128)rx_stamp_high[dir] << 64 | (uint64_t)lk->rx_stamp;
    int64_t given = time_cycle(port, rx_stamp_fs[dir]);
    unsigned __int128 expected[2];
    int64_t arrived[2];
    int64_t error[2];
    int straddle[2];
    int across_load[2];
    int load_shifted[2];
    int early = 0, near = 0;
    for (int last = 0; last < 2; last++) {
        int64_t pos = lf->header_call + 9 * last;
        int64_t call = pos / LANE_W;
        arrived[last] = -1;
        if (lk->calls - call < HIST)
            arrived[last] = time_cycle_after(port, lk->call_time[call % HIST] +
                                                       (rx_word_call(lk, lf, 9 * last) - 1 - call) * lk->tx_period) +
                            rx_lane_skew(lk, lf->header_lane);
        if (given < 0 || !time_value(port, arrived[last], &expected[last])) {
            sc->unmapped++;
            sc->rx_bad[last]++;
            return;
        }
        error[last] = time_error(stamp, expected[last]);

        // Find the TIME_INCR write whose exception applies, and any load between arrival and stamp
        straddle[last] = -1;
        across_load[last] = 0;
        load_shifted[last] = 0;
        for (int i = 0; i < tt->events; i++) {
            int64_t t = tt->event_cycle[i];
            unsigned __int128 step;
            if (tt->event_load[i]) {
                if (arrived[last] <= t && given > t) {
                    across_load[last] = 1;
                    if (load_step(port, i, &step))
                        load_shifted[last] |=
                            ((stamp - expected[last] - step) & (((unsigned __int128)1 << 80) - 1)) == 0;
                }
            } else if (arrived[last] <= t && given >= t + 8)
                straddle[last] = i;
            else if (arrived[last] <= t && given > t)
                early = 1;
            else if (arrived[last] > t && given <= t + 200)
                near = 1;
        }
    }
    sc->rx_early += early;
    sc->rx_near += near;

    // Exact readings
    int exact_bad[2] = {0, 0};
    for (int last = 0; last < 2; last++) {
        if (straddle[last] >= 0)
            continue;
        exact_bad[last] = error[last] != 0 && !load_shifted[last];
        sc->rx_load_step[last] += error[last] != 0 && load_shifted[last];
        sc->rx_bad[last] += exact_bad[last];
        sc->rx_load[last] += across_load[last];
        sc->rx_load_bad[last] += across_load[last] && exact_bad[last];
    }
    if (straddle[0] < 0)
        rx_phase_count(dir, lk, lf, exact_bad[0]);
    if (straddle[0] < 0 && exact_bad[0])
        stamp_report(dir, "RX stamp of line frame %d, header symbol on lane %d at bits %d to %d of its lane words, "
                     "share %lld bits ahead of the latest lane (skew %lld cycles), stamp cycles %lld and %lld, given in "
                     "cycle %lld%s: expected %04x_%016llx, seen %04x_%016llx, error %lld", (int)(lf - lk->frames),
                     lf->header_lane, (int)(rx_header_bit(lk, lf, 0) % LANE_W),
                     (int)(rx_header_bit(lk, lf, 0) % LANE_W) + 9,
                     (long long)(rx_latest_start(lk) - rx_share_start(lk, lf->header_lane)),
                     (long long)rx_lane_skew(lk, lf->header_lane), (long long)arrived[0], (long long)arrived[1],
                     (long long)given,
                     across_load[0] || across_load[1] ? " across a load" : "", (unsigned)(expected[0] >> 64),
                     (unsigned long long)expected[0], (unsigned)(stamp >> 64), (unsigned long long)stamp,
                     (long long)error[0]);

    // Readings that fall under the write exception
    if (straddle[0] < 0)
        return;
    int ok = 0;
    int64_t k = 0;
    int i = straddle[0];
    int64_t delta = (int64_t)tt->event_old[i] - (int64_t)tt->event_new[i];
    int64_t span = given - arrived[0];
    if (error[0] == 0) {
        ok = 1;
    } else if (delta != 0 && error[0] % delta == 0 && error[0] / delta <= span && -(error[0] / delta) <= span) {
        ok = 1;
        k = error[0] / delta;
    }
    sc->rx_straddle++;
    sc->rx_straddle_bad += !ok;
    if (ok && k < sc->k_min)
        sc->k_min = k;
    if (ok && k > sc->k_max)
        sc->k_max = k;
    if (!ok) {
        stamp_report(dir, "RX stamp of line frame %d across the TIME_INCR write in cycle %lld (0x%08x to 0x%08x), "
                     "arrived in cycle %lld, given in cycle %lld: error %lld is no multiple k of the change with |k| "
                     "<= %lld", (int)(lf - lk->frames), (long long)tt->event_cycle[i], tt->event_old[i],
                     tt->event_new[i], (long long)arrived[0], (long long)given, (long long)error[0], (long long)span);
    }
}

static void reset_watch_frame(struct link *lk, int dir, int status);

void bd_model_rx_seg(int dir, int sop, int eop, int status, int cls, int nbytes, const svBitVecVal *data, long long now,
                     int retry)
{
    struct link *lk = &links[dir];
    if (sop) {
        if (lk->rx_active) {
            report(lk, dir, "RX start of frame inside a frame");
            lk->rx_errors++;
        }
        lk->rx_active = 1;
        lk->rx_len = 0;
        lk->rx_cls = cls;
        lk->rx_stamp_valid = lk->rx_stamp_valid == 2;
    }
    if (!lk->rx_active) {
        report(lk, dir, "RX segment outside a frame");
        lk->rx_errors++;
        return;
    }
    if (now != lk->bus_now) {
        lk->bus_busy = now - lk->bus_now < lk->rx_period + lk->rx_period / 2 &&
                       (lk->bus_sops >= 2 || lk->bus_eops >= 2 || lk->bus_segs >= 8);
        lk->bus_now = now;
        lk->bus_sops = 0;
        lk->bus_eops = 0;
        lk->bus_segs = 0;
    }
    lk->bus_sops += sop;
    lk->bus_eops += eop;
    lk->bus_segs++;
    if (lk->rx_len / 16 < FRAME_MAX / 16 + 8) {
        lk->rx_seg_time[lk->rx_len / 16] = now;
        lk->rx_seg_busy[lk->rx_len / 16] = (char)lk->bus_busy;
    }
    for (int i = 0; i < nbytes && lk->rx_len < FRAME_MAX + 32; i++)
        lk->rx_buf[lk->rx_len++] = (unsigned char)(data[i >> 2] >> (8 * (i & 3)));
    if (eop) {
        lk->rx_active = 0;
        if (status == ST_OK)
            write_pcap(lk, lk->rx_buf, lk->rx_len, now);
        count_frame(lk->rx_stat, status, lk->rx_len);
        lk->rx_status_count[status & 7]++;
        reset_watch_frame(lk, dir, status);
        if (lk->retry) {
            int before = lk->rx_ptr;
            check_rx_retry(lk, dir, status);
            struct line_frame *lf = &lk->frames[(lk->rx_ptr > 0 ? lk->rx_ptr - 1 : 0) % MAX_FRAMES];
            trace(dir, now, "RX %d bytes status %d class %d, line frames %d to %d, last seq %d client %lld", lk->rx_len,
                  status, cls, before, lk->rx_ptr - 1, lf->seq, (long long)lf->client);
        } else {
            int before = lk->rx_ptr;
            check_rx_frame(lk, dir, status, retry);
            trace(dir, now, "RX %d bytes status %d class %d, line frames %d to %d", lk->rx_len, status, cls, before,
                  lk->rx_ptr - 1);
        }
        lk->rx_stamp_valid = 0;
    }
}

// Spread of stamps less the departure or arrival cycle of the first bit of the header symbol, in cycles
static long long rx_stamp_spread(struct link *lk)
{
    return (long long)((lk->stamp_rx_max[0] - lk->stamp_rx_min[0] + (int64_t)TIME_INCR - 1) / (int64_t)TIME_INCR);
}

static long long tx_stamp_spread(struct link *lk, int want_count)
{
    int64_t lo = 0, hi = 0;
    long long count = 0;
    for (int i = 0; i < lk->nclient && i < MAX_FRAMES; i++) {
        if (!lk->tx_stamp_valid[i] || lk->client[i].header_call < 0)
            continue;
        int64_t value = lk->tx_stamps[i] - (int64_t)TIME_INCR * (lk->client[i].header_call / LANE_W);
        if (!count || value < lo)
            lo = value;
        if (!count || value > hi)
            hi = value;
        count++;
    }
    return want_count ? count : (long long)((hi - lo + (int64_t)TIME_INCR - 1) / (int64_t)TIME_INCR);
}


// Receiver view of retry after a switch into bypass: the frames in the dropped beats never reach the receiver, and
// the frame cut by the stand-in beat ends poisoned, so its expected number stops there and later frames are futures
static void switch_retry_view(struct link *lk, int dir, int64_t first_index)
{
    struct line_frame *first = &lk->frames[first_index % MAX_FRAMES];
    int expected;
    if (first_index >= lk->nframes) {
        if (lk->frame_action != ACT_ACCEPT || !lk->rx_known)
            return;
        lk->rx_expected = lk->frame_seq;
        return;
    }
    if (first->action != ACT_ACCEPT || !lk->rx_known) {
        lk->rx_known = 0;
        return;
    }
    expected = first->seq;
    for (int64_t i = first_index; i < lk->nframes; i++) {
        struct line_frame *lf = &lk->frames[i % MAX_FRAMES];
        if (lf->fate != FATE_NONE)
            continue;
        int d = (lf->seq - expected + SEQ_MOD) % SEQ_MOD;
        lf->action = d == 0 ? ACT_ACCEPT : d < SEQ_HALF ? ACT_FUTURE : ACT_DUP;
        const unsigned char *bytes = lf->rx_bytes ? lf->rx_bytes : lf->bytes;
        int status = expected_status(bytes, lf->len, lf->end);
        if (lf->action == ACT_ACCEPT && !lf->damaged && !lf->garbled && (status == ST_OK || status == ST_ERROR))
            expected = (expected + 1) % SEQ_MOD;
        trace(dir, lf->start_fs, "line frame %lld seq %d after the switch: %s (E %d)", (long long)i, lf->seq,
              lf->action == ACT_ACCEPT ? "accept" : lf->action == ACT_FUTURE ? "future" : "dup", expected);
    }
    if (lk->in_frame && lk->frame_fate == FATE_NONE) {
        int d = (lk->frame_seq - expected + SEQ_MOD) % SEQ_MOD;
        lk->frame_action = d == 0 ? ACT_ACCEPT : d < SEQ_HALF ? ACT_FUTURE : ACT_DUP;
    }
    lk->rx_expected = expected;
}

// The first marker codeword that reached the decoder input after a bypass change, as the observer captured it with
// the line mask removed. Going into bypass, every beat of an earlier codeword whose last symbol lies in the 32 line
// cycles that end with the one carrying the marker's first symbol is dropped. A frame whose START lies in those
// beats is lost, and the frame open before them ends poisoned. Stream positions are taken on the TX lanes, where
// line cycle c carries lane bits 125c to 125c+124.
long long bd_model_switch_marker(int dir, const svBitVecVal *word)
{
    struct link *lk = &links[dir];
    uint16_t line[BD_RS_N];
    int64_t found = -1;
    char text[200];
    for (int64_t i = lk->markers_seen > 64 ? lk->markers_seen - 64 : 0; i < lk->markers_seen && found < 0; i++) {
        int64_t k = lk->marker_ring[i % 64];
        if (k < 0 || k >= lk->next_cw || lk->calls - (lk->base + CW_LANE_BITS * k) / LANE_W > HIST - 8)
            continue;
        read_codeword(lk, k, line);
        int same = 1;
        for (int sym = 0; sym < BD_RS_N && same; sym++) {
            uint16_t got = 0;
            for (int b = 0; b < 10; b++) {
                int at = 10 * sym + b;
                got |= (uint16_t)(((word[at >> 5] >> (at & 31)) & 1u) << b);
            }
            same = got == (uint16_t)(line[sym] ^ (sym >= MASK_FIRST ? LINE_MASK : 0));
        }
        if (same)
            found = k;
    }
    if (!lk->switch_requested) {
        printf("model dir %d: marker codeword %lld reached the decoder input after a bypass change without a request\n",
               dir, (long long)found);
        return found;
    }
    lk->switch_requested = 0;
    lk->switch_count++;
    if (found < 0) {
        snprintf(text, sizeof(text), "bypass switch marker codeword at the decoder input matches no recent marker codeword");
        report(lk, dir, text);
        lk->rx_errors++;
        return -1;
    }
    lk->switch_marker = found;
    lk->switch_first_beat = 5 * found;
    lk->switch_predicted_lost = 0;
    lk->switch_predicted_poison = 0;
    if (!lk->bypass) {
        printf("model dir %d: switch back to the FEC at marker codeword %lld, nothing dropped\n", dir, (long long)found);
        return found;
    }

    // Dropped beats, by the cycle of their last symbol
    int64_t stream0 = 4 * lk->lane_base[0] / 5;
    int64_t marker_symbol = stream0 + (int64_t)BD_RS_N * found;
    int64_t marker_cycle = marker_symbol / 100;
    int64_t first_beat = 5 * found;
    for (int64_t beat = 5 * found - 1; beat >= 5 * (found - 16) && beat >= 0; beat--) {
        int64_t last = stream0 + (int64_t)BD_RS_N * (beat / 5) + (1028 * (beat % 5) + 1027) / 10;
        if (last / 100 < marker_cycle - 31)
            break;
        first_beat = beat;
    }
    lk->switch_first_beat = first_beat;

    // Fates of the frames not yet delivered and of the one in progress on the line
    int64_t first_index = lk->nframes;
    for (int64_t i = lk->rx_ptr; i <= lk->nframes; i++) {
        int open = i == lk->nframes;
        if (open && !lk->in_frame)
            break;
        struct line_frame *lf = &lk->frames[i % MAX_FRAMES];
        int64_t start = open ? lk->frame_start_beat : lf->start_beat;
        int64_t end = open ? INT64_MAX : lf->end_beat;
        int64_t first_byte = open ? lk->frame_first_byte_beat : lf->first_byte_beat;
        int fate = FATE_NONE;
        if (open ? lk->frame_garbled : lf->garbled)
            continue;
        if (start >= first_beat && start < 5 * found)
            fate = FATE_LOST;
        else if (start < first_beat && end >= first_beat)
            fate = first_byte >= 0 && first_byte < first_beat ? FATE_POISON : FATE_LOST;
        if (fate == FATE_NONE)
            continue;
        if (i < first_index)
            first_index = i;
        lk->switch_predicted_lost += fate == FATE_LOST;
        lk->switch_predicted_poison += fate == FATE_POISON;
        printf("model dir %d: line frame %lld (START in beat %lld, %s) %s at the switch\n", dir, (long long)i,
               (long long)start, open ? "still on the line" : "ended", fate == FATE_LOST ? "lost" : "poisoned");
        if (open) {
            lk->frame_fate = fate;
            lk->frame_damaged = 1;
            lk->frame_damage_bytes = fate == FATE_POISON ? 1 : 0;
        } else {
            lf->fate = fate;
            lf->damaged = 1;
            lf->damage_bytes = fate == FATE_POISON ? 1 : 0;
        }
    }
    printf("model dir %d: switch into bypass at marker codeword %lld (stream symbol %lld, line cycle %lld), beats %lld to %lld dropped, %lld frames lost, %lld poisoned\n",
           dir, (long long)found, (long long)marker_symbol, (long long)marker_cycle, (long long)first_beat,
           (long long)(5 * found - 1), (long long)lk->switch_predicted_lost, (long long)lk->switch_predicted_poison);
    if (lk->retry && first_index <= lk->nframes && (first_index < lk->nframes || lk->in_frame))
        switch_retry_view(lk, dir, first_index);
    return found;
}

// Results by index
long long bd_model_stat(int dir, int which)
{
    struct link *lk = &links[dir];
    if (which >= 240 && which < 240 + START_LAT_STATS)
        return start_latency_stat(dir, which - 240);
    switch (which) {
    case 0: return lk->nclient;
    case 1: return lk->nframes;
    case 2: return lk->tx_errors + (lk->nclient - lk->client_checked);
    case 3: return lk->rx_errors;
    case 4: return lk->rx_ok;
    case 5: return lk->rx_bad_status;
    case 6: return lk->rx_lost;
    case 7: return lk->nframes - lk->rx_ptr;
    case 8: return lk->cw_total;
    case 9: return lk->cw_corrected;
    case 10: return lk->cw_uncorr + lk->cw_miscorrect;
    case 11: return lk->sym_corrected;
    case 12: return lk->lat_max;
    case 13: return lk->lat_spread;
    case 14: return lk->tx_lat_max;
    case 15: return lk->tx_lat_count ? lk->tx_lat_min : -1;
    case 16: return lk->tx_lat_count;
    case 17: return lk->lat_bucket[0].count + lk->lat_bucket[1].count + lk->lat_bucket[2].count;
    case 18: return lk->synced;
    case 19: return lk->cw_miscorrect;
    case 40: return lk->tx_inj_cw;
    case 41: return lk->tx_inj_sym;
    case 42: return lk->fcs_frames;
    case 43: return lk->stamp_rx_count;
    case 44:
        return lk->stamp_rx_count ? rx_stamp_spread(lk) : -1;
    case 45: return tx_stamp_spread(lk, 1);
    case 46: return tx_stamp_spread(lk, 0);
    case 47: return lk->garbled_events;
    case 48: return lk->tx_inj_max;
    case 49: return lk->tx_inj_at_max;
    case 50: return lk->delivered_count;
    case 51: return lk->order_errors;
    case 52: return lk->line_dup;
    case 53: return lk->line_future;
    case 54: return lk->rx_retry;
    case 55: return lk->line_replays;
    case 56: return lk->line_aborts;
    case 57: return lk->nack_count;
    case 58: return lk->nack_lat_max;
    case 59: return lk->nack_lat_count;
    case 60: return lk->replay_lat_max;
    case 61: return lk->replay_lat_count;
    case 62: {
        long long open = 0;
        int64_t lo = lk->nack_count > NACK_EVENTS ? lk->nack_count - NACK_EVENTS : 0;
        for (int64_t i = lo; i < lk->nack_count; i++)
            open += lk->nacks[i % NACK_EVENTS].want_replay && !lk->nacks[i % NACK_EVENTS].resolved;
        return open;
    }
    case 63: return lk->nclient - 1 - lk->delivered_client;
    case 64: return lk->nack_first_hit;
    case 65: return lk->lost_updates;
    case 66: return lk->tx_inits;
    case 67: return lk->init_acks;
    case 68: return lk->line_replays_damaged;
    case 69: return lk->replay_lat_first_max;
    case 70: return lk->pulse_total;
    case 71: return lk->pulse_tail - lk->pulse_head;
    case 72: return lk->rx_inits;
    case 73: return lk->skipped_at_drop;
    case 74: return lk->window_errors;
    case 75: return lk->ack_seen;
    case 216: return lk->start_acks;
    case 217: return lk->msg_beat_most;
    case 218: return lk->msg_beats_three;
    case 219: return lk->client_skipped;
    case 233: return lk->client_cut;
    case 220: return lk->msg_blocks_shared;
    case 221: case 222: case 223: case 224: case 225: case 226: case 227: case 228:
        return lk->msg_kind[which - 221];
    case 76: return lk->markers_seen;
    case 77: return lk->rate_state == 5;
    case 78: return lk->rate_end_word - lk->rate_start_word;
    case 79: return lk->rate_bytes;
    case 80: return lk->rate_frames;
    case 81: return lk->stamp_pairs;
    case 82: return lk->stamp_replay_errors;
    case 83: return lk->stamp_unpaired;
    case 84: return lk->stamp_pairs ? lk->stamp_pair_max - lk->stamp_pair_min : -1;
    case 85: return lk->stamp_replayed;
    case 86: return lk->rx_expected;
    case 87: return lk->rate_dic_start - lk->rate_dic_end;
    case 88: return lk->rewinds;
    case 89: return lk->msg_sent;
    case 91: return lk->ack_seen ? (lk->tx_next_new - lk->ack_line + SEQ_MOD) % SEQ_MOD : -1;
    case 90: return lk->nack_msgs;
    case 92: return lk->once_left;
    case 93: return lk->empty_frames;
    case 94: return lk->init_words;
    case 95: return lk->rate_owed_start - lk->rate_owed_end;
    case 96: return lk->owed;
    case 400: return lk->rate_marker_owed_start - lk->rate_marker_owed_end;
    case 97: return lk->slot_debt;
    case 98: return lk->tx_next_new;
    case 99: return lk->seq_wraps;
    case 169: return lk->replay_wraps;
    case 197: return lk->gate_drops;
    case 198: return lk->gate_tail - lk->gate_head;
    case 160: return lk->slot_words;
    case 161: return lk->slot_msgs;
    case 162: return lk->slot_beats;
    case 163: return lk->slot_off_word1;
    case 164: return lk->rate_slot_words;
    case 165: return lk->rate_slot_msgs;
    case 166: return lk->rate_slot_beats;
    case 167: return lk->rate_gap_extra;
    case 168: return lk->rate_slot_off_word1;
    case 170: return lk->step_old_last;
    case 171: return lk->step_new_first;
    case 172: return lk->step_marker_found;
    case 173: return lk->step_old_max;
    case 174: return lk->step_new_max;
    case 175: return lk->lost_start_symbol;
    case 176: return lk->switch_marker;
    case 177: return lk->step_wrong;
    case 178: return lk->switch_predicted_lost;
    case 179: return lk->switch_predicted_poison;
    case 194: return lk->stale_starts;
    case 195: return lk->last_end_cw;
    case 196: return lk->last_end_lat;
    case 190: return lk->fault_cut_frames;
    case 191: return lk->fault_cut_delivered;
    case 192: return lk->fault_cut_error;
    case 193: return lk->starts_while_down;
    case 200: return stamp_checks[dir].tx_count;
    case 201: return stamp_checks[dir].tx_bad[0];
    case 202: return stamp_checks[dir].tx_near;
    case 203: return stamp_checks[dir].rx_count;
    case 204: return stamp_checks[dir].rx_bad[0];
    case 205: return stamp_checks[dir].rx_early;
    case 206: return stamp_checks[dir].rx_near;
    case 207: return stamp_checks[dir].rx_straddle;
    case 208: return stamp_checks[dir].rx_straddle_bad;
    case 209: return stamp_checks[dir].k_min;
    case 210: return stamp_checks[dir].k_max;
    case 211: return stamp_checks[dir].rx_load[0];
    case 212: return stamp_checks[dir].rx_load_bad[0];
    case 213: return stamp_checks[dir].unmapped;
    case 214: return time_ports[dir].events;
    case 215: return stamp_checks[dir].rx_load_step[0];
    case 230: return lk->spoiled_markers;
    case 231: return lk->fault_words;
    case 232: return lk->rx_down_drops;
    case 188: return lk->switch_lost;
    case 189: return lk->switch_poisoned;
    default:
        if (which >= 100 && which < 100 + STAT_BINS)
            return lk->tx_stat[which - 100];
        if (which >= 120 && which < 120 + STAT_BINS)
            return lk->rx_stat[which - 120];
        if (which >= 140 && which < 140 + CLASSES)
            return lk->credit_valid[which - 140] ? lk->credit_line[which - 140] : -1;
        if (which >= 180 && which < 188)
            return lk->rx_status_count[which - 180];
        if (which >= 150 && which < 150 + CLASSES)
            return lk->credit_updates[which - 150];
        if (which >= 20 && which < 28)
            return lk->lane_sym[which - 20];
        if (which >= 30 && which < 39) {
            struct latency_group *g = &lk->lat_bucket[(which - 30) / 3];
            int field = (which - 30) % 3;
            return field == 0 ? g->count : field == 1 ? (g->count ? g->min : -1) : (g->count ? g->max : -1);
        }
        return 0;
    }
}

// Frames still undelivered that carried no damage
long long bd_model_missing(int dir)
{
    struct link *lk = &links[dir];
    long long missing = 0;
    for (int i = lk->rx_ptr; i < lk->nframes; i++) {
        struct line_frame *lf = &lk->frames[i % MAX_FRAMES];
        if (!lf->damaged && !lf->garbled && (!lk->retry || lf->action == ACT_ACCEPT || lf->action == ACT_PLAIN))
            missing++;
    }
    return missing;
}

// Traffic from pcap files
static unsigned char **pcap_frames;
static int *pcap_lens;
static int pcap_count;

int bd_pcap_load(const char *path)
{
    FILE *f = fopen(path, "rb");
    if (!f)
        return -1;
    uint32_t head[6];
    if (fread(head, sizeof(head), 1, f) != 1 || (head[0] != 0xA1B2C3D4 && head[0] != 0xA1B23C4D)) {
        fclose(f);
        return -1;
    }
    for (int i = 0; i < pcap_count; i++)
        free(pcap_frames[i]);
    free(pcap_frames);
    free(pcap_lens);
    pcap_frames = NULL;
    pcap_lens = NULL;
    pcap_count = 0;
    uint32_t rec[4];
    int cap = 0;
    while (fread(rec, sizeof(rec), 1, f) == 1) {
        if (pcap_count == cap) {
            cap = cap ? 2 * cap : 256;
            pcap_frames = (unsigned char **)realloc(pcap_frames, (size_t)cap * sizeof(*pcap_frames));
            pcap_lens = (int *)realloc(pcap_lens, (size_t)cap * sizeof(*pcap_lens));
        }
        pcap_frames[pcap_count] = (unsigned char *)malloc(rec[2] + 1);
        if (fread(pcap_frames[pcap_count], 1, rec[2], f) != rec[2])
            break;
        pcap_lens[pcap_count++] = (int)rec[2];
    }
    fclose(f);
    return pcap_count;
}

int bd_pcap_len(int index)
{
    return index < pcap_count ? pcap_lens[index] : 0;
}

int bd_pcap_byte(int index, int offset)
{
    return pcap_frames[index][offset];
}

// Frames delivered around resets and link drops, by how they end. A strict watch allows an end other than OK only
// with status 5, with RETRY while retry is on, or with the status of the undamaged line frame that it repeats. A
// loose watch allows any end other than OK. Either way an OK frame must repeat a whole line frame that ended OK.
enum {
    RW_FRAMES,
    RW_OK,
    RW_OK_UNSENT,
    RW_ERROR,
    RW_ERROR_UNSENT,
    RW_RETRY,
    RW_WANTED,
    RW_LOOSE,
    RW_BAD_STATUS,
    RW_CUT_FRAMES,
    RW_CUT_STATUS,
    RW_CUT_LATE,
    RW_CUT_LATE_BAD,
    RW_EARLY_STATUS,
    RW_CORE_FRAMES,
    RW_CORE_BAD,
    RW_LOOSE_OTHER,
    RW_COUNT
};

struct reset_watch {
    int mode;
    int64_t count[RW_COUNT];
    int64_t by_status[8];
    int reports;
    int cut_armed;
    int64_t cut_frames;
    int64_t cut_assert_fs;
    int64_t cut_edge_fs;
    int core_armed;
};

static struct reset_watch reset_watches[2];

static void reset_watch_report(int dir, const char *format, ...)
{
    struct reset_watch *w = &reset_watches[dir];
    if (w->reports++ >= MAX_REPORTS)
        return;
    va_list args;
    va_start(args, format);
    printf("model dir %d: reset watch: ", dir);
    vprintf(format, args);
    printf("\n");
    va_end(args);
}

// Index of the first line frame not yet matched whose bytes the delivered frame repeats, whole or as a prefix,
// with the status that frame must end with (-1 for a frame cut on the line); nframes for the frame still open on
// the line; -1 for none
static int64_t reset_watch_match(struct link *lk, int prefix, int *want)
{
    int len = lk->rx_len;
    int64_t last = lk->nframes < lk->rx_ptr + 4096 ? lk->nframes : lk->rx_ptr + 4096;
    for (int64_t i = lk->rx_ptr; i < last; i++) {
        struct line_frame *lf = &lk->frames[i % MAX_FRAMES];
        const unsigned char *bytes = lf->rx_bytes ? lf->rx_bytes : lf->bytes;
        int fits = prefix ? len <= lf->len : len == lf->len && lf->cls == lk->rx_cls;
        if (fits && !memcmp(bytes, lk->rx_buf, (size_t)len)) {
            *want = lf->end == END_CUT || lf->fault_cut || lf->damaged ? -1 : expected_status(bytes, lf->len, lf->end);
            return i;
        }
    }
    if (prefix && lk->in_frame && len <= lk->frame_len &&
        !memcmp(lk->frame_flipped ? lk->frame_rx_buf : lk->frame_buf, lk->rx_buf, (size_t)len)) {
        *want = -1;
        return lk->nframes;
    }
    return -1;
}

// Core edge at which a segment sampled at time t was driven, edge 1 being the first edge after the RX reset
static int64_t reset_cut_edge(struct link *lk, struct reset_watch *w, int64_t t)
{
    if (w->cut_edge_fs == INT64_MAX || lk->rx_period <= 0)
        return 0;
    return (t - w->cut_edge_fs + lk->rx_period / 2) / lk->rx_period;
}

// Status rule of the last RX reset, for a frame that started on the line before it and ended on the client bus
// after it: status 5 if its last segment was driven at core edge 2 or later, else the status of its line frame
static void reset_watch_cut(struct link *lk, int dir, int status)
{
    struct reset_watch *w = &reset_watches[dir];
    int whole_want = -1;
    int prefix_want = -1;
    int64_t whole = reset_watch_match(lk, 0, &whole_want);
    int64_t match = status != ST_ERROR && whole >= 0 ? whole : reset_watch_match(lk, 1, &prefix_want);
    if (match < 0 || match >= w->cut_frames || lk->bus_now < w->cut_assert_fs)
        return;
    int64_t end_edge = reset_cut_edge(lk, w, lk->bus_now);
    int64_t start_edge = reset_cut_edge(lk, w, lk->rx_seg_time[0]);
    if (end_edge >= 2) {
        w->count[RW_CUT_FRAMES]++;
        w->count[RW_CUT_LATE] += start_edge >= 2;
        if (status == ST_ERROR)
            return;
        w->count[RW_CUT_STATUS]++;
        w->count[RW_CUT_LATE_BAD] += start_edge >= 2;
        reset_watch_report(dir, "frame of %d bytes from before the RX reset, %s, first segment driven at core edge %lld "
                           "and last at edge %lld, ended with status %d, not 5", lk->rx_len,
                           whole >= 0 ? "whole" : "a prefix of its line frame", (long long)start_edge,
                           (long long)end_edge, status);
        return;
    }

    // Before edge 2 the frame keeps its line frame's own end, status 5 only for a frame cut on the line
    if (status == ST_ERROR ? prefix_want == -1 || (whole >= 0 && whole_want == ST_ERROR)
                           : whole >= 0 && (whole_want == status || (status == ST_RETRY && lk->retry)))
        return;
    w->count[RW_EARLY_STATUS]++;
    reset_watch_report(dir, "frame of %d bytes from before the RX reset, last segment driven at core edge %lld, "
                       "ended with status %d, not its line frame's own status", lk->rx_len, (long long)end_edge, status);
}

// After a core reset every frame delivered must have started after the restart, so it is whole with its line
// frame's status, or a prefix ended with status 5 by a link drop
static void reset_watch_core(struct link *lk, int dir, int status)
{
    struct reset_watch *w = &reset_watches[dir];
    int want = -1;
    int64_t match = reset_watch_match(lk, status == ST_ERROR, &want);
    w->count[RW_CORE_FRAMES]++;
    if (match >= 0 && (status == ST_ERROR || status == want || (status == ST_RETRY && lk->retry)))
        return;
    w->count[RW_CORE_BAD]++;
    reset_watch_report(dir, "frame of %d bytes after a core reset ended with status %d, %s", lk->rx_len, status,
                       match < 0 ? (status == ST_ERROR ? "no prefix of a line frame" : "not the whole of any line frame")
                                 : "which its line frame does not carry");
}

static void reset_watch_frame(struct link *lk, int dir, int status)
{
    struct reset_watch *w = &reset_watches[dir];
    int want = -1;
    int64_t match;
    if (!w->mode)
        return;
    w->count[RW_FRAMES]++;
    w->by_status[status & 7]++;
    if (w->cut_armed)
        reset_watch_cut(lk, dir, status);
    if (w->core_armed)
        reset_watch_core(lk, dir, status);
    if (status == ST_OK) {
        match = reset_watch_match(lk, 0, &want);
        if (match >= 0 && want == ST_OK) {
            w->count[RW_OK]++;
        } else {
            w->count[RW_OK_UNSENT]++;
            reset_watch_report(dir, "frame of %d bytes delivered OK in cycle %lld that %s", lk->rx_len,
                               (long long)(links[0].tx_period > 0 ? lk->bus_now / links[0].tx_period : 0),
                               match < 0 ? "repeats no line frame" : "repeats a line frame that did not end OK");

            // Name the client frame it came from, so that it can be traced on the line
            for (int64_t j = lk->nclient - 1; j >= 0 && j >= lk->nclient - 4096; j--) {
                unsigned char bytes[FRAME_MAX + 64];
                int bad_client;
                struct client_frame *cf = &lk->client[j % MAX_FRAMES];
                if (client_want(cf, bytes, &bad_client) == lk->rx_len && !memcmp(bytes, lk->rx_buf, (size_t)lk->rx_len)) {
                    reset_watch_report(dir, "it is client frame %lld of %lld, handed over in cycle %lld, line frames %d",
                                       (long long)j, (long long)lk->nclient,
                                       (long long)(links[0].tx_period > 0 ? cf->time / links[0].tx_period : 0), lk->nframes);
                    break;
                }
            }
        }
        return;
    }
    if (status == ST_ERROR) {
        w->count[RW_ERROR]++;
        if (reset_watch_match(lk, 1, &want) < 0) {
            w->count[RW_ERROR_UNSENT]++;
            reset_watch_report(dir, "frame of %d bytes ended with status 5 is no prefix of a line frame", lk->rx_len);
        }
        return;
    }
    if (status == ST_RETRY && lk->retry) {
        w->count[RW_RETRY]++;
        return;
    }
    match = reset_watch_match(lk, 0, &want);
    if (match >= 0 && want == status) {
        w->count[RW_WANTED]++;
    } else if (w->mode == 2) {
        w->count[RW_LOOSE]++;
        if (status != ST_POISON) {
            w->count[RW_LOOSE_OTHER]++;
            reset_watch_report(dir, "frame of %d bytes ended with status %d, allowed loosely but neither poisoned nor 5",
                               lk->rx_len, status);
        }
    } else {
        w->count[RW_BAD_STATUS]++;
        reset_watch_report(dir, "frame of %d bytes ended with status %d, %s", lk->rx_len, status,
                           match < 0 ? "not the whole of any line frame" : "which its line frame does not carry");
    }
}

// Mode 0 stops the watch, 1 watches strictly and 2 loosely; the counts run on
void bd_model_reset_watch(int dir, int mode)
{
    reset_watches[dir].mode = mode;
}

// The receiver's RX reset is asserted now: every line frame started so far is from before it. The first core edge
// after it is given next.
void bd_model_reset_cut(int dir, long long now)
{
    struct reset_watch *w = &reset_watches[dir];
    struct link *lk = &links[dir];
    w->cut_armed = 1;
    w->cut_frames = lk->nframes + (lk->in_frame ? 1 : 0);
    w->cut_assert_fs = now;
    w->cut_edge_fs = INT64_MAX;
}

void bd_model_reset_cut_edge(int dir, long long edge)
{
    reset_watches[dir].cut_edge_fs = edge;
}

// The receiver's core reset has ended; judge every frame delivered from now on
void bd_model_reset_core(int dir)
{
    reset_watches[dir].core_armed = 1;
}

long long bd_model_reset_count(int dir, int which)
{
    struct reset_watch *w = &reset_watches[dir];
    if (which >= 0 && which < RW_COUNT)
        return w->count[which];
    if (which >= 32 && which < 40)
        return w->by_status[which - 32];
    return 0;
}

// Frames across a link fault, judged on the TX line whatever the garble setting. The watch keeps its own word
// state, so the tail of a cut frame is seen even where the frame parse has already closed that frame. Client frames
// are found by their length and FCS, which the line carries, so a frame sent again after a cut is found as well.
#define CUT_HASH (1 << 18)
#define CUT_WINDOWS 1024
#define CUT_REPORTS 60
#define CUT_PENDING 64

// Remote fault reaches the lanes within the TX latency limit of 24 cycles
#define CUT_REMOTE_LAG 24

enum {
    CUT_CLIENTS, CUT_WHOLE_ONCE, CUT_WHOLE_REPEAT, CUT_MISSING, CUT_MISSING_CUT, CUT_MISSING_DOWN,
    CUT_MISSING_EARLY, CUT_SENT_WHILE_DOWN, CUT_OUT_DATA, CUT_OUT_TERM, CUT_OUT_ERROR, CUT_OUT_ABORT,
    CUT_CONT_FAULT, CUT_CONT_IDLE, CUT_BY_FAULT, CUT_BY_IDLE, CUT_BY_START, CUT_UNKNOWN, CUT_WHOLE_FRAMES,
    CUT_WHOLE_UNKNOWN, CUT_ACK_STARTS, CUT_ACK_BAD, CUT_WINDOWS_SEEN, CUT_RX_OK, CUT_RX_REPEAT, CUT_RX_BAD_WHOLE,
    CUT_RX_UNKNOWN_OK, CUT_RX_MISSING, CUT_IDLE_IN_FRAME, CUT_RX_CUT_OK, CUT_SENT_AFTER_CUT, CUT_OPEN_FAULT,
    CUT_OPEN_IDLE, CUT_COUNT
};

struct cut_watch {
    int on;
    int ack_watch;
    int64_t first_client;
    int64_t indexed;
    uint64_t *keys;
    int64_t *slots;
    char *whole;
    char *cut;
    char *rx_ok;
    int in_frame;
    int paused;
    int filler;
    int broken;
    int after_cut;
    int cut_by_idle;
    int outside_run;
    int term_whole;
    int64_t cut_call;
    int64_t last_client;
    unsigned char *pending[CUT_PENDING];
    int pending_len[CUT_PENDING];
    int64_t pending_last[CUT_PENDING];
    int64_t pending_start[CUT_PENDING];
    int npending;
    int64_t count[CUT_COUNT];
    int64_t down_fs[CUT_WINDOWS];
    int64_t up_fs[CUT_WINDOWS];
    int windows;
    int down;
    int64_t remote_on_fs[CUT_WINDOWS];
    int64_t remote_off_fs[CUT_WINDOWS];
    int remote_windows;
    int remote;
    int margin;
    int64_t start_fs;
    unsigned char rx_buf[FRAME_MAX + 64];
    int rx_len;
    int rx_active;
    int64_t rx_first_fs;
    int rx_seen;
    int reports;
};

static struct cut_watch cuts[2];

static void cut_report(int dir, const char *format, ...)
{
    struct cut_watch *w = &cuts[dir];
    if (w->reports++ >= CUT_REPORTS)
        return;
    va_list args;
    va_start(args, format);
    printf("cut watch %d: ", dir);
    vprintf(format, args);
    printf("\n");
    va_end(args);
}

static uint64_t cut_key(const unsigned char *bytes, int len)
{
    uint32_t fcs = len >= 4 ? (uint32_t)bytes[len - 4] | (uint32_t)bytes[len - 3] << 8 |
                                  (uint32_t)bytes[len - 2] << 16 | (uint32_t)bytes[len - 1] << 24
                            : 0;
    return (uint64_t)len << 32 | fcs;
}

static int cut_hash(uint64_t key)
{
    return (int)((key * 0x9E3779B97F4A7C15ull) >> (64 - 18));
}

static int64_t cut_cycle(struct link *lk, int64_t fs)
{
    return lk->tx_period > 0 ? fs / lk->tx_period : 0;
}

// Enter the client frames handed over since the last call
static void cut_index(struct link *lk, struct cut_watch *w)
{
    unsigned char want[FRAME_MAX + 64];
    int bad;
    for (; w->indexed < lk->nclient; w->indexed++) {
        int64_t j = w->indexed;
        if (j - w->first_client >= MAX_FRAMES)
            return;
        int len = client_want(&lk->client[j % MAX_FRAMES], want, &bad);
        uint64_t key = cut_key(want, len);
        int slot = cut_hash(key);
        while (w->slots[slot])
            slot = (slot + 1) & (CUT_HASH - 1);
        w->keys[slot] = key;
        w->slots[slot] = j + 1;
        w->whole[j % MAX_FRAMES] = 0;
        w->cut[j % MAX_FRAMES] = 0;
        w->rx_ok[j % MAX_FRAMES] = 0;
    }
}

// Client frame with exactly these line bytes, preferring one not yet seen on the line (or by the partner's client)
static int64_t cut_find(struct link *lk, struct cut_watch *w, const unsigned char *bytes, int len, int rx)
{
    unsigned char want[FRAME_MAX + 64];
    int bad;
    int64_t found = -1;
    uint64_t key = cut_key(bytes, len);
    for (int slot = cut_hash(key); w->slots[slot]; slot = (slot + 1) & (CUT_HASH - 1)) {
        int64_t j = w->slots[slot] - 1;
        if (w->keys[slot] != key || client_want(&lk->client[j % MAX_FRAMES], want, &bad) != len ||
            memcmp(want, bytes, (size_t)len))
            continue;
        if (found < 0 || !(rx ? w->rx_ok : w->whole)[j % MAX_FRAMES])
            found = j;
        if (!(rx ? w->rx_ok : w->whole)[j % MAX_FRAMES])
            break;
    }
    return found;
}

// Client frame whose line bytes start with a cut frame, first after the last frame placed on the line and then
// before it, because retry can send an older frame after a newer one
static int64_t cut_prefix(struct link *lk, struct cut_watch *w, const unsigned char *bytes, int len)
{
    unsigned char want[FRAME_MAX + 64];
    int bad;
    int64_t first = w->last_client + 1 > w->first_client ? w->last_client + 1 : w->first_client;
    for (int64_t j = first; j < lk->nclient && j < first + 256; j++) {
        int full = client_want(&lk->client[j % MAX_FRAMES], want, &bad);
        if (len <= full && !memcmp(want, bytes, (size_t)len))
            return j;
    }
    for (int64_t j = first - 1; j >= w->first_client && j >= first - 256; j--) {
        int full = client_want(&lk->client[j % MAX_FRAMES], want, &bad);
        if (len <= full && !memcmp(want, bytes, (size_t)len))
            return j;
    }
    return -1;
}

// Client frame near the last one placed on the line that shares the longest first part with a frame, for reports
static int64_t cut_nearest(struct link *lk, struct cut_watch *w, const unsigned char *bytes, int len, int *same)
{
    unsigned char want[FRAME_MAX + 64];
    int bad;
    int64_t found = -1;
    *same = -1;
    for (int64_t j = w->last_client - 16; j <= w->last_client + 16; j++) {
        if (j < w->first_client || j >= lk->nclient)
            continue;
        int full = client_want(&lk->client[j % MAX_FRAMES], want, &bad);
        int n = 0;
        while (n < len && n < full && want[n] == bytes[n])
            n++;
        if (n > *same) {
            *same = n;
            found = j;
        }
    }
    return found;
}

void bd_model_cut_watch(int dir, int on)
{
    struct cut_watch *w = &cuts[dir];
    struct link *lk = &links[dir];
    if (!w->keys) {
        w->keys = (uint64_t *)calloc(CUT_HASH, sizeof(uint64_t));
        w->slots = (int64_t *)calloc(CUT_HASH, sizeof(int64_t));
        w->whole = (char *)calloc(MAX_FRAMES, 1);
        w->cut = (char *)calloc(MAX_FRAMES, 1);
        w->rx_ok = (char *)calloc(MAX_FRAMES, 1);
    }
    if (on && !w->on) {
        memset(w->slots, 0, CUT_HASH * sizeof(int64_t));
        memset(w->count, 0, sizeof(w->count));
        w->first_client = lk->nclient;
        w->indexed = lk->nclient;
        w->last_client = lk->nclient - 1;
        w->in_frame = 0;
        w->after_cut = 0;
        w->windows = 0;
        w->down = 0;
        w->remote_windows = 0;
        w->remote = 0;
        w->paused = 0;
        w->rx_active = 0;
        w->rx_seen = 0;
        w->reports = 0;
        w->npending = 0;
    }
    w->on = on;
}

// START words from now on must carry no ACK, as with retry off
void bd_model_cut_ack_watch(int dir, int on)
{
    cuts[dir].ack_watch = on;
}

// Link state of the sending port, given on every change
void bd_model_cut_link(int dir, long long now, int down)
{
    struct cut_watch *w = &cuts[dir];
    if (down == w->down)
        return;
    w->down = down;
    if (down && w->windows < CUT_WINDOWS) {
        w->down_fs[w->windows] = now;
        w->up_fs[w->windows] = -1;
        w->windows++;
    } else if (!down && w->windows > 0) {
        w->up_fs[w->windows - 1] = now;
    }
}

// Remote fault state of the sending port, given on every change, with the cycles by which a change may show late
void bd_model_cut_remote(int dir, long long now, int on, int margin)
{
    struct cut_watch *w = &cuts[dir];
    w->margin = margin;
    if (on == w->remote)
        return;
    w->remote = on;
    if (on && w->remote_windows < CUT_WINDOWS) {
        w->remote_on_fs[w->remote_windows] = now;
        w->remote_off_fs[w->remote_windows] = -1;
        w->remote_windows++;
    } else if (!on && w->remote_windows > 0) {
        w->remote_off_fs[w->remote_windows - 1] = now;
    }
}

// IDLE words inside a frame cut it only while the sending port receives remote fault. The frame must have started
// on the line before the fault ended, because the first frame after it can hold filler IDLE words at once.
static int cut_by_remote(struct link *lk, struct cut_watch *w, int64_t t)
{
    int64_t slack = (int64_t)w->margin * lk->tx_period;
    int64_t lag = (int64_t)CUT_REMOTE_LAG * lk->tx_period;
    for (int k = 0; k < w->remote_windows; k++) {
        int64_t off = w->remote_off_fs[k] < 0 ? INT64_MAX / 2 : w->remote_off_fs[k];
        if (t >= w->remote_on_fs[k] - slack && t <= off + lag + slack && w->start_fs < off + slack)
            return 1;
    }
    return 0;
}

// Spoil the lane number of one lane's marker in every marker codeword of a period, 0 to stop
void bd_model_spoil_lane(int dir, int period, int lane)
{
    links[dir].spoil_period = period;
    links[dir].spoil_lane = lane + 1;
}

// One word of the TX line, ahead of the frame parse
static void cut_word(struct link *lk, int dir, struct codeword *cw, const uint16_t *msg, int ctrl, int first_ctrl,
                     int bit, int block_bit)
{
    struct cut_watch *w = &cuts[dir];
    static const char *names[4] = {"data", "TERM", "ERROR", "ABORT"};
    if (!w->on)
        return;
    int64_t call = bit_call(lk, cw->index, bit);
    int type = ctrl ? (int)msg_field(msg, bit, 4) : -1;
    int slot = (bit - block_bit - 1) / 64 == 1;
    int kind = type < 0 ? 0 : type >= T_TERM0 ? 1 : type == T_ERROR ? 2 : type == T_ABORT ? 3 : -1;

    // An ERROR word in word 0 of the first beat of FAULT or IDLE words ends the frame that they cut
    if (type == T_ERROR && w->in_frame && !w->paused) {
        int cut = cut_error(lk, msg, bit, block_bit);
        if (cut) {
            w->count[cut == 2 ? CUT_BY_FAULT : CUT_BY_IDLE]++;
            w->in_frame = 0;
            w->after_cut = 1;
            w->cut_by_idle = cut == 1;
            w->cut_call = call;
            w->term_whole = 0;
            w->filler = 0;
            return;
        }
    }

    // FAULT words must find no frame open
    if (type == T_FAULT) {
        if (w->in_frame) {
            w->count[CUT_OPEN_FAULT]++;
            cut_report(dir, "FAULT word in cycle %lld inside a frame that no ERROR word ended", (long long)call);
            w->after_cut = 1;
            w->cut_by_idle = 0;
            w->cut_call = call;
        }
        w->in_frame = 0;
        return;
    }

    // Skip IDLE words in the slot of word 1 and filler IDLE words, which the receiver removes from a frame. Only
    // remote fault cuts a frame with IDLE words.
    if (type == T_IDLE) {
        if (w->in_frame && !slot && !w->paused) {
            if (cut_by_remote(lk, w, word_fs(lk, cw, bit))) {
                w->paused = 1;
                w->cut_call = call;
            } else if (!w->filler) {
                w->count[CUT_IDLE_IN_FRAME]++;
            }
            w->filler = 1;
        }
        return;
    }
    w->filler = 0;
    if (type == T_START) {
        w->outside_run = 0;
        if (w->in_frame && w->paused) {
            w->count[CUT_OPEN_IDLE]++;
            cut_report(dir, "START in cycle %lld inside a frame that remote fault IDLE words cut in cycle %lld and no word ended",
                       (long long)call, (long long)w->cut_call);
        } else if (w->in_frame) {
            w->count[CUT_BY_START]++;
        }
        w->in_frame = 1;
        w->paused = 0;
        w->broken = 0;
        w->after_cut = 0;
        w->start_fs = word_fs(lk, cw, bit);
        if (w->ack_watch) {
            uint64_t payload = msg_field(msg, first_ctrl ? bit + 4 : bit + 8, 56);
            uint64_t word = payload << 8 | (uint64_t)type;
            w->count[CUT_ACK_STARTS]++;
            if ((word >> 25) & 0x1FFF) {
                w->count[CUT_ACK_BAD]++;
                cut_report(dir, "START in cycle %lld with ACK valid %d and ACK %d", (long long)call,
                           (int)((word >> 37) & 1), (int)((word >> 25) & 0xFFF));
            }
        }
        return;
    }
    if (kind < 0)
        return;
    if (!w->in_frame) {
        w->count[CUT_OUT_DATA + kind]++;
        if (w->after_cut) {
            w->count[w->cut_by_idle ? CUT_CONT_IDLE : CUT_CONT_FAULT]++;
            cut_report(dir, "%s word in cycle %lld continues the frame that %s words cut in cycle %lld",
                       names[kind], (long long)call, w->cut_by_idle ? "IDLE" : "FAULT", (long long)w->cut_call);
        } else if (!w->outside_run) {
            cut_report(dir, "%s word outside a frame in cycle %lld", names[kind], (long long)call);
        }
        w->after_cut = 0;
        w->outside_run = 1;
        return;
    }
    if (w->paused && !w->broken) {
        w->count[CUT_CONT_IDLE]++;
        w->broken = 1;
        cut_report(dir, "%s word in cycle %lld continues a frame after remote fault IDLE words from cycle %lld",
                   names[kind], (long long)call, (long long)w->cut_call);
    }
    if (kind > 0) {
        w->term_whole = kind == 1 && !w->broken;
        w->in_frame = 0;
    }
}

// A frame that the parse closes: whole, or cut on the line
static void cut_frame_end(struct link *lk, int dir, int end)
{
    struct cut_watch *w = &cuts[dir];
    int whole = end == END_TERM && w->term_whole;
    if (!w->on)
        return;
    w->term_whole = 0;
    cut_index(lk, w);

    // A frame with IDLE words inside it that still ends in its own TERM with every byte is counted whole, and the
    // IDLE words are reported as a continued frame
    if (end == END_TERM && !whole && cut_find(lk, w, lk->frame_buf, lk->frame_len, 0) >= 0)
        whole = 1;
    if (whole) {
        int64_t j = cut_find(lk, w, lk->frame_buf, lk->frame_len, 0);
        w->count[CUT_WHOLE_FRAMES]++;
        if (j < 0) {
            w->count[CUT_WHOLE_UNKNOWN]++;
            cut_report(dir, "whole frame of %d bytes on the line that no client frame matches", lk->frame_len);
            return;
        }
        w->whole[j % MAX_FRAMES] += w->whole[j % MAX_FRAMES] < 100;
        w->last_client = j;
        return;
    }
    if (end == END_CUT || end == END_TERM) {
        int64_t j = cut_prefix(lk, w, lk->frame_buf, lk->frame_len);

        // A frame can be cut on the line before the client bus has taken its last segment, so match it at the end
        if (j < 0 && w->npending < CUT_PENDING) {
            int k = w->npending++;
            w->pending[k] = (unsigned char *)malloc((size_t)lk->frame_len + 1);
            memcpy(w->pending[k], lk->frame_buf, (size_t)lk->frame_len);
            w->pending_len[k] = lk->frame_len;
            w->pending_last[k] = w->last_client;
            w->pending_start[k] = lk->frame_start_fs;
            w->last_client++;
            return;
        }
        if (j < 0) {
            w->count[CUT_UNKNOWN]++;
            cut_report(dir, "cut frame of %d bytes in cycle %lld, more than the watch holds", lk->frame_len,
                       (long long)cut_cycle(lk, lk->frame_start_fs));
            return;
        }
        w->cut[j % MAX_FRAMES] = 1;
        w->last_client = j;
    }
}

// Match the cut frames that were on the line before their client frame was handed over
static void cut_settle(struct link *lk, int dir, struct cut_watch *w)
{
    int64_t last = w->last_client;
    for (int k = 0; k < w->npending; k++) {
        int same;
        w->last_client = w->pending_last[k];
        int64_t j = cut_prefix(lk, w, w->pending[k], w->pending_len[k]);
        if (j >= 0) {
            w->cut[j % MAX_FRAMES] = 1;
        } else {
            int64_t near = cut_nearest(lk, w, w->pending[k], w->pending_len[k], &same);
            w->count[CUT_UNKNOWN]++;
            cut_report(dir, "cut frame of %d bytes that no client frame starts with, started in cycle %lld; client frame %lld (the last on the line %lld) shares its first %d bytes",
                       w->pending_len[k], (long long)cut_cycle(lk, w->pending_start[k]), (long long)near,
                       (long long)w->pending_last[k], same);
        }
        free(w->pending[k]);
    }
    w->npending = 0;
    w->last_client = last;
}

// Client RX segments of the partner, for the frames of this direction
void bd_model_cut_rx_seg(int dir, int sop, int eop, int status, int nbytes, const svBitVecVal *data, long long now,
                         int margin)
{
    struct cut_watch *w = &cuts[dir];
    struct cut_watch *rx = &cuts[1 - dir];
    struct link *lk = &links[dir];
    if (!w->on)
        return;
    w->rx_seen = 1;
    if (sop) {
        w->rx_active = 1;
        w->rx_len = 0;
        w->rx_first_fs = now;
    }
    if (!w->rx_active)
        return;
    for (int i = 0; i < nbytes && w->rx_len < FRAME_MAX + 32; i++)
        w->rx_buf[w->rx_len++] = (unsigned char)(data[i >> 2] >> (8 * (i & 3)));
    if (!eop)
        return;
    w->rx_active = 0;
    cut_index(lk, w);
    int64_t j = cut_find(lk, w, w->rx_buf, w->rx_len, 1);
    if (j < 0 || !w->whole[j % MAX_FRAMES]) {
        if (status == ST_OK) {
            w->count[CUT_RX_UNKNOWN_OK]++;
            cut_report(dir, "frame of %d bytes delivered OK that was never whole on the line", w->rx_len);
        }
        return;
    }
    // A frame open on the client bus when the receiving port's link falls ends with status 5
    if (status == ST_ERROR) {
        int64_t slack = (int64_t)margin * links[1 - dir].tx_period;
        for (int k = 0; k < rx->windows; k++)
            if (rx->down_fs[k] >= w->rx_first_fs - slack && rx->down_fs[k] <= now) {
                w->count[CUT_RX_CUT_OK]++;
                w->rx_ok[j % MAX_FRAMES]++;
                return;
            }
    }
    if (status != ST_OK) {
        w->count[CUT_RX_BAD_WHOLE]++;
        cut_report(dir, "client frame %lld, whole on the line, delivered with status %d in cycle %lld", (long long)j,
                   status, (long long)cut_cycle(&links[1 - dir], now));
        return;
    }
    if (w->rx_ok[j % MAX_FRAMES]++)
        w->count[CUT_RX_REPEAT]++;
    w->count[CUT_RX_OK]++;
}

// Settle the account of every client frame. A frame missing from the line must have been cut there or have started
// while the link was down; margin gives the cycles by which the MAC may see a link change late.
void bd_model_cut_finish(int dir, int margin, int account)
{
    struct cut_watch *w = &cuts[dir];
    struct link *lk = &links[dir];
    int64_t slack = (int64_t)margin * lk->tx_period;
    cut_index(lk, w);
    cut_settle(lk, dir, w);
    if (lk->nclient - w->first_client > MAX_FRAMES)
        cut_report(dir, "%lld client frames, more than the watch holds", (long long)(lk->nclient - w->first_client));
    w->count[CUT_WINDOWS_SEEN] = w->windows;
    w->count[CUT_CLIENTS] = w->indexed - w->first_client;
    for (int64_t j = w->first_client; j < w->indexed; j++) {
        struct client_frame *cf = &lk->client[j % MAX_FRAMES];
        int inside = 0;
        int deep = 0;
        int64_t offset = 0;
        for (int k = 0; k < w->windows; k++) {
            int64_t up = w->up_fs[k] < 0 ? INT64_MAX / 2 : w->up_fs[k];
            if (cf->time >= w->down_fs[k] && cf->time <= up + slack) {
                inside = 1;
                offset = cut_cycle(lk, cf->time - w->down_fs[k]);
            }
            deep |= cf->time >= w->down_fs[k] + slack && cf->time <= up - slack;
        }
        int copies = w->whole[j % MAX_FRAMES];
        w->count[CUT_WHOLE_ONCE] += copies == 1;
        w->count[CUT_WHOLE_REPEAT] += copies > 1;
        w->count[CUT_RX_MISSING] += copies > 0 && !w->rx_ok[j % MAX_FRAMES];
        if (copies > 0 && !w->rx_ok[j % MAX_FRAMES] && w->rx_seen && account)
            cut_report(dir, "client frame %lld, whole on the line, never delivered OK", (long long)j);
        if (copies > 1 && account)
            cut_report(dir, "client frame %lld taken in cycle %lld is whole on the line %d times", (long long)j,
                       (long long)cut_cycle(lk, cf->time), copies);
        if (copies > 0) {
            if (w->cut[j % MAX_FRAMES]) {
                w->count[CUT_SENT_AFTER_CUT]++;
                if (account)
                    cut_report(dir, "client frame %lld taken in cycle %lld was cut on the line and sent again whole",
                               (long long)j, (long long)cut_cycle(lk, cf->time));
            }
            if (deep) {
                w->count[CUT_SENT_WHILE_DOWN]++;
                if (account)
                        cut_report(dir, "client frame %lld started in cycle %lld, %lld cycles into a link fall, and was sent",
                               (long long)j, (long long)cut_cycle(lk, cf->time), (long long)offset);
            }
            continue;
        }
        w->count[CUT_MISSING]++;
        if (w->cut[j % MAX_FRAMES]) {
            w->count[CUT_MISSING_CUT]++;
            continue;
        }
        if (inside) {
            w->count[CUT_MISSING_DOWN]++;
            continue;
        }

        // Name the nearest link fall for the report
        int64_t near = INT64_MAX;
        for (int k = 0; k < w->windows; k++)
            if (w->down_fs[k] > cf->time && w->down_fs[k] - cf->time < near)
                near = w->down_fs[k] - cf->time;
        w->count[CUT_MISSING_EARLY]++;
        if (account)
            cut_report(dir, "client frame %lld of %d bytes taken in cycle %lld, %lld cycles before the link fell, never on the line whole",
                   (long long)j, cf->len, (long long)cut_cycle(lk, cf->time),
                   near == INT64_MAX ? -1ll : (long long)cut_cycle(lk, near));
    }
    for (int k = 0; k < w->windows && k < 32; k++)
        printf("cut watch %d: link down from cycle %lld to %lld\n", dir, (long long)cut_cycle(lk, w->down_fs[k]),
               w->up_fs[k] < 0 ? -1ll : (long long)cut_cycle(lk, w->up_fs[k]));
    for (int k = 0; k < w->remote_windows && k < 32; k++)
        printf("cut watch %d: remote fault from cycle %lld to %lld\n", dir,
               (long long)cut_cycle(lk, w->remote_on_fs[k]),
               w->remote_off_fs[k] < 0 ? -1ll : (long long)cut_cycle(lk, w->remote_off_fs[k]));
}

long long bd_model_cut_stat(int dir, int which)
{
    return which >= 0 && which < CUT_COUNT ? cuts[dir].count[which] : 0;
}

// Link watch of one line, for drops of both lines. It follows frames by their own words: a START opens a frame, and
// TERM, ERROR, ABORT or FAULT words end it. It needs the cut watch of both lines, whose client frame index it uses.
enum {
    LINK_OPEN_AT_START, LINK_OPEN_AT_INIT, LINK_OPEN_AT_FINISH, LINK_INITS, LINK_INIT_ACKED, LINK_MODE_STARTS,
    LINK_MODE_ACK_BAD, LINK_MODE_ABORTS, LINK_MODE_PARTS, LINK_MODE_CUT, LINK_MODE_WHOLE, LINK_MODE_RX_OK,
    LINK_MODE_RX_MISSING, LINK_MODE_RX_BAD, LINK_MODE_RX_REPEAT, LINK_COUNT
};

struct link_watch {
    int on;
    int open;
    int64_t start_call;
    int start_seq;
    int init_counted;
    int init_epoch;
    int init_epoch_valid;
    int mode_armed;
    int mode_on;
    int start_mode;
    int cut_mode;
    int cut_pending;
    int64_t mode_fs;
    char *whole_mode;
    int64_t *whole_fs;
    char *rx_mode;
    unsigned char rx_buf[FRAME_MAX + 64];
    int rx_len;
    int rx_active;
    int64_t rx_first_fs;
    int64_t count[LINK_COUNT];
};

static struct link_watch link_watches[2];

void bd_model_link_watch(int dir, int on)
{
    struct link_watch *v = &link_watches[dir];
    if (!v->whole_mode) {
        v->whole_mode = (char *)calloc(MAX_FRAMES, 1);
        v->whole_fs = (int64_t *)calloc(MAX_FRAMES, sizeof(int64_t));
        v->rx_mode = (char *)calloc(MAX_FRAMES, 1);
    }
    if (on && !v->on) {
        memset(v->count, 0, sizeof(v->count));
        memset(v->whole_mode, 0, MAX_FRAMES);
        v->open = 0;
        v->init_epoch_valid = 0;
        v->mode_armed = 0;
        v->mode_on = 0;
        v->start_mode = 0;
        v->cut_pending = 0;
        v->rx_active = 0;
    }
    v->on = on;
}

// Open a window after a retry mode change while the link is down, from the first word after the next run of FAULT
// words on the line. START words in it must carry no ACK, no ABORT may stand in it, no part of a frame taken before
// the change (at time mark) may start in it, and every frame sent whole in it must reach the partner's client whole.
void bd_model_link_mode(int dir, int on, long long mark)
{
    struct link_watch *v = &link_watches[dir];
    v->mode_armed = on;
    v->mode_fs = mark;
    if (!on)
        v->mode_on = 0;
}

static void link_word(struct link *lk, int dir, struct codeword *cw, const uint16_t *msg, int ctrl, int first_ctrl,
                      int bit)
{
    struct link_watch *v = &link_watches[dir];
    struct cut_watch *w = &cuts[dir];
    if (!v->on || !ctrl)
        return;
    int64_t call = bit_call(lk, cw->index, bit);
    int type = (int)msg_field(msg, bit, 4);
    uint64_t payload = msg_field(msg, first_ctrl ? bit + 4 : bit + 8, 56);

    // Open the mode window where the FAULT words of the drop end
    if (v->mode_armed == 1 && type == T_FAULT)
        v->mode_armed = 2;
    if (v->mode_armed == 2 && type != T_FAULT) {
        v->mode_armed = 0;
        v->mode_on = 1;
        cut_report(dir, "retry mode window opens in cycle %lld", (long long)call);
    }
    switch (type) {
    case T_START:
        // The parse ends the open frame right after this word, so keep its window flag for that end
        v->cut_pending = v->open;
        v->cut_mode = v->open && v->start_mode;
        if (v->open) {
            v->count[LINK_OPEN_AT_START]++;
            cut_report(dir, "START in cycle %lld while the frame of the START in cycle %lld (sequence number %d) has no end",
                       (long long)call, (long long)v->start_call, v->start_seq);
        }
        v->open = 1;
        v->start_call = call;
        v->start_seq = (int)(payload & 0xFFF);
        v->init_counted = 0;
        v->start_mode = v->mode_on;
        if (v->mode_on) {
            v->count[LINK_MODE_STARTS]++;
            if ((payload >> 17) & 0x1FFF) {
                v->count[LINK_MODE_ACK_BAD]++;
                cut_report(dir, "START in cycle %lld with ACK valid %d and ACK %d after the retry mode change",
                           (long long)call, (int)((payload >> 29) & 1), (int)((payload >> 17) & 0xFFF));
            }
        }
        break;
    case T_MSG: {
        int kind = (int)(payload & 15);
        int epoch = (int)((payload >> 4) & 0xFF);
        struct link_watch *partner = &link_watches[1 - dir];
        if (kind == MSG_INIT) {
            v->count[LINK_INITS]++;
            v->init_epoch = epoch;
            v->init_epoch_valid = 1;
            if (v->open && !v->init_counted) {
                v->init_counted = 1;
                v->count[LINK_OPEN_AT_INIT]++;
                cut_report(dir, "START in cycle %lld (sequence number %d) has no end when INIT epoch %d goes out in cycle %lld",
                           (long long)v->start_call, v->start_seq, epoch, (long long)call);
            }
        } else if (kind == MSG_INIT_ACK && partner->on && partner->init_epoch_valid && epoch == partner->init_epoch) {
            partner->count[LINK_INIT_ACKED]++;
        }
        break;
    }
    case T_ABORT:
        if (v->mode_on) {
            v->count[LINK_MODE_ABORTS]++;
            cut_report(dir, "ABORT word in cycle %lld after the retry mode change", (long long)call);
        }
        v->open = 0;
        break;
    case T_ERROR:
    case T_FAULT:
        v->open = 0;
        break;
    default:
        if (type >= T_TERM0)
            v->open = 0;
    }
    (void)w;
}

// A frame that the parse closes inside the mode window: whole, or a part that must not belong to the retry session
static void link_frame_end(struct link *lk, int dir, int end)
{
    struct link_watch *v = &link_watches[dir];
    struct cut_watch *w = &cuts[dir];
    static const char *ends[4] = {"with TERM", "with ERROR", "with ABORT", "cut"};
    int mode = v->cut_pending ? v->cut_mode : v->start_mode;
    if (v->cut_pending)
        v->cut_pending = 0;
    else
        v->start_mode = 0;
    if (!v->on || !w->on || !mode)
        return;
    cut_index(lk, w);
    int64_t j = end == END_TERM ? cut_find(lk, w, lk->frame_buf, lk->frame_len, 0) : -1;
    if (j >= 0) {
        v->count[LINK_MODE_WHOLE]++;
        v->whole_mode[j % MAX_FRAMES] = 1;
        v->whole_fs[j % MAX_FRAMES] = lk->frame_start_fs;
        v->rx_mode[j % MAX_FRAMES] = 0;
        return;
    }
    int64_t last = w->last_client;
    j = cut_prefix(lk, w, lk->frame_buf, lk->frame_len);
    w->last_client = last;
    if (j >= 0 && lk->client[j % MAX_FRAMES].time < v->mode_fs) {
        v->count[LINK_MODE_PARTS]++;
        cut_report(dir, "%d bytes of client frame %lld, taken in cycle %lld before the mode change, start in cycle %lld and end %s",
                   lk->frame_len, (long long)j, (long long)cut_cycle(lk, lk->client[j % MAX_FRAMES].time),
                   (long long)cut_cycle(lk, lk->frame_start_fs), ends[end & 3]);
    } else {
        v->count[LINK_MODE_CUT]++;
        cut_report(dir, "frame of %d bytes in the mode window starts in cycle %lld and ends %s, client frame %lld",
                   lk->frame_len, (long long)cut_cycle(lk, lk->frame_start_fs), ends[end & 3], (long long)j);
    }
}

// Client RX segments of the partner, for the frames sent whole in the mode window
void bd_model_link_rx_seg(int dir, int sop, int eop, int status, int nbytes, const svBitVecVal *data, long long now)
{
    struct link_watch *v = &link_watches[dir];
    struct cut_watch *w = &cuts[dir];
    struct link *lk = &links[dir];
    if (!v->on || !w->on)
        return;
    if (sop) {
        v->rx_active = 1;
        v->rx_len = 0;
        v->rx_first_fs = now;
    }
    if (!v->rx_active)
        return;
    for (int i = 0; i < nbytes && v->rx_len < FRAME_MAX + 32; i++)
        v->rx_buf[v->rx_len++] = (unsigned char)(data[i >> 2] >> (8 * (i & 3)));
    if (!eop)
        return;
    v->rx_active = 0;
    cut_index(lk, w);
    int64_t j = cut_find(lk, w, v->rx_buf, v->rx_len, 1);
    if (j < 0 || !v->whole_mode[j % MAX_FRAMES] || v->rx_first_fs <= v->whole_fs[j % MAX_FRAMES])
        return;
    if (status == ST_OK) {
        v->rx_mode[j % MAX_FRAMES] += v->rx_mode[j % MAX_FRAMES] < 100;
    } else {
        v->count[LINK_MODE_RX_BAD]++;
        cut_report(dir, "client frame %lld, sent whole after the mode change, delivered with status %d in cycle %lld",
                   (long long)j, status, (long long)cut_cycle(&links[1 - dir], now));
    }
}

// Settle the frames sent whole in the mode window, and a frame still open at the end
void bd_model_link_finish(int dir)
{
    struct link_watch *v = &link_watches[dir];
    struct cut_watch *w = &cuts[dir];
    struct link *lk = &links[dir];
    v->count[LINK_OPEN_AT_FINISH] = v->open;
    if (v->open)
        cut_report(dir, "START in cycle %lld (sequence number %d) still has no end", (long long)v->start_call,
                   v->start_seq);
    v->count[LINK_MODE_RX_OK] = 0;
    v->count[LINK_MODE_RX_MISSING] = 0;
    v->count[LINK_MODE_RX_REPEAT] = 0;
    cut_index(lk, w);
    for (int64_t j = w->first_client; j < w->indexed; j++) {
        if (!v->whole_mode[j % MAX_FRAMES])
            continue;
        int got = v->rx_mode[j % MAX_FRAMES];
        v->count[LINK_MODE_RX_OK] += got > 0;
        v->count[LINK_MODE_RX_MISSING] += got == 0;
        v->count[LINK_MODE_RX_REPEAT] += got > 1;
        if (got != 1)
            cut_report(dir, "client frame %lld, sent whole after the mode change, delivered OK %d times", (long long)j,
                       got);
    }
}

long long bd_model_link_stat(int dir, int which)
{
    return which >= 0 && which < LINK_COUNT ? link_watches[dir].count[which] : 0;
}

#ifdef __cplusplus
}
#endif
