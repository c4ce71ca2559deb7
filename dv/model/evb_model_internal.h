/* Reference model internals */

#ifndef EVB_MODEL_INTERNAL_H
#define EVB_MODEL_INTERNAL_H

#include <stdint.h>
#include <stddef.h>

#define MAX_PORTS 16
#define NUM_CLASSES 4
#define NUM_DESTS 4
#define MAX_PAYLOAD_WORDS 4096
#define CELL_WORDS 16
#define BEAT_WORDS 8
#define ERROR_QUEUE_DEPTH 64

/* Cycles allowed between a trailer transfer and the lookup or close it causes.
 * The completion latency bound is 24 cycles with an idle block, so these leave
 * room for sixteen ports that meet in the ID lane and the close path. */
#define CLOSE_MARGIN 64
#define ORDER_MARGIN 128

/* A header that was not answered retry opens or joins its event within this
 * many cycles of the transfer of its word 2 */
#define OPEN_LATENCY 12

/* Headers of one event from every port can meet in the ID lane, which takes
 * one a cycle, so a header is answered this many cycles after its word 2 */
#define LOOKUP_LATENCY (OPEN_LATENCY + MAX_PORTS)

/* Out-of-order events held at once */
#define OUT_OF_ORDER_PLACES 8

#define NEVER_CYCLE ((long long)1 << 62)

/* Serial arithmetic spans */
#define ID_SPAN ((long long)1 << 32)
#define ID_HALF ((long long)1 << 31)
#define ID_QUARTER ((long long)1 << 30)

/* An accept moves the newest ID within this many cycles of its transfer */
#define ACCEPT_LATENCY OPEN_LATENCY

/* Largest ID_WINDOW that the specification supports */
#define ID_WINDOW_MAX ((uint32_t)1 << 29)

/* A port that has its answer takes words again within this many cycles */
#define HELD_SLACK 256

/* A class's watermark is cleared within this many cycles of the lookup of a
 * header or the processing of an accept that leaves it 2^30 behind */
#define CLEAR_LATENCY (LOOKUP_LATENCY + NUM_CLASSES)

/* Fragment kinds decided at the transfer of tlast */
enum fragment_kind {
    KIND_FRAMING,
    KIND_DISABLED,
    KIND_CANDIDATE
};

/* Fragment fates decided by the output */
enum fragment_fate {
    FATE_OPEN,
    FATE_SENT,
    FATE_DISCARDED,
    FATE_ORPHAN,
    FATE_OUT_OF_WINDOW
};

/* Dispositions for the statistics, one bit each */
enum disposition {
    DISP_FRAMING = 1 << 0,
    DISP_DISABLED = 1 << 1,
    DISP_REPEAT = 1 << 2,
    DISP_ACCEPTED = 1 << 3,
    DISP_ORPHAN = 1 << 4,
    DISP_DUPLICATE = 1 << 5,
    DISP_LATE_LOOKUP = 1 << 6,
    DISP_LATE_CLOSE = 1 << 7,
    DISP_REFUSED = 1 << 8,
    DISP_UNEXPECTED = 1 << 9,
    DISP_OUT_OF_WINDOW = 1 << 10,
    DISP_ANY = 0x7FF
};

/* Whether a port is expected by the class of an event */
enum port_expectation {
    PORT_NOT_EXPECTED,
    PORT_EXPECTED,
    PORT_MAYBE_EXPECTED
};

typedef struct {
    int *items;
    int count;
    int capacity;
} int_list;

typedef struct {
    int port;
    int cls;
    int kind;
    int fate;
    uint32_t id;
    long long seq;
    int late_classes;
    uint32_t bcid;
    uint32_t length;
    uint32_t received;
    uint32_t kept;
    uint32_t stored;
    int grant_cls;
    int crc_error;
    int length_error;
    int bcid_range;
    int truncated;
    long long first_cycle;
    long long last_cycle;
    long long word2_cycle;
    int lookup_held;
    uint32_t *payload;
    int event;
    int run;
    int stat_epoch;
    int disposition;
    int orphan_required;
    int out_of_window_required;

    /* configuration at the transfer */
    int data_driven;
    uint32_t id_window;
    uint32_t orphan_wait;
    uint32_t class_expected[NUM_CLASSES];
    int class_expects_port;
    int class_single_port;
    int window_checked;

    /* memory fault injected into the stored fragment */
    int fault_kind;
    uint32_t fault_position;
    uint32_t fault_mask;
    int sent_stored;

    /* Sends of the event already seen when the fault was reported, so only
     * the reads from that send on meet it, and the reads that met it */
    int fault_after;
    int fault_stat_epoch;
    int fault_reads;
} model_fragment;

/* Memory faults, as evb_model_memory_fault takes them */
enum memory_fault {
    FAULT_NONE,
    FAULT_CORRECTED,
    FAULT_DATA,
    FAULT_LINK,
    FAULT_LINK_CORRECTED
};

/* Fault kinds that sit in a chain link */
#define FAULT_IN_LINK(kind) ((kind) == FAULT_LINK || (kind) == FAULT_LINK_CORRECTED)

/* A fault reported after the primary of the frozen event was sent. Only the
 * spy's reads and the freeing after the release can meet it. */
typedef struct {
    int slot;
    uint32_t id;
    int port;
    int fragment;
    int kind;
    uint32_t position;
    uint32_t mask;
    uint32_t cells;
    int freeze;
    int stat_epoch;

    /* No spy data read since the last release when it was reported, so no
     * cell or chain place of the spy can predate it */
    int clean;
    long long reads_lo;
    long long reads_hi;
    int released;
    int freeing_open;
    int irq_cleared;
    int irq_cleared_released;
    int settled;
} held_fault;

#define HELD_FAULTS 16

/* Interrupt causes of IRQ_STATUS */
#define IRQ_CFG_REJECT 0x01u
#define IRQ_ECC_UNCORRECTABLE 0x02u
#define IRQ_LEAK 0x08u
#define IRQ_ECC_CORRECTED 0x40u
#define IRQ_SPY_FROZEN 0x80u

/* Cell chains of one fragment, taken in turn by its cells */
#define FRAGMENT_CHAINS 4

/* Shadowed configuration */
typedef struct {
    uint32_t port_enable;
    uint32_t mode;
    uint32_t dest_enable;
    uint32_t orphan_wait;
    uint32_t bcid_max;
    uint32_t xoff_cells;
    uint32_t xon_cells;
    uint32_t headroom_cells;
    uint32_t busy_min_time;
    uint32_t handles_xoff;
    uint32_t handles_xon;
    uint32_t cam_xoff;
    uint32_t id_window;
    uint32_t mon_dest;
    uint32_t mon_cells;
    uint32_t mon_quantum;
    uint32_t spy_cells;
    uint32_t class_ctrl[NUM_CLASSES];
    uint32_t expected[NUM_CLASSES];
    uint32_t timeout[NUM_CLASSES];
    uint32_t frag_max_cells[NUM_CLASSES];
    uint32_t reserved_cells[NUM_CLASSES];
    uint32_t quantum[NUM_CLASSES];
    uint32_t mon_prescale[NUM_CLASSES];
} model_config;

typedef struct {
    uint32_t id;
    long long seq;
    int run;
    int data_driven;
    int next_in_bucket;

    /* trigger accept */
    int has_accept;
    int accept_cls;
    uint32_t accept_bcid;
    int hint;
    int hint_valid;
    long long accept_cycle;
    int accept_stat_epoch;

    /* candidate fragments per port, in transfer order */
    int_list candidates[MAX_PORTS];

    /* output */
    int sent;
    int dest;
    int cls;
    uint32_t bcid;
    uint32_t received;
    uint32_t expected;
    int partial;
    int truncated_any;
    int identity_pending;
    long long close_lo;
    long long close_hi;
    int sent_stat_epoch;

    /* error records */
    int record_type;
    uint32_t record_received;
    uint32_t record_missing;
    uint32_t record_bcid;
    int record_cls;
    int record_stat_epoch;
    int truncation_record;

    /* configuration at open */
    model_config config_at_open;
    int config_valid;
    uint32_t expected_at_open;
    int lossless;
    int forward;
    int id_ordered;
    uint32_t timeout;

    /* output and record times, for the out-of-order places */
    long long sent_first;
    long long sent_last;
    long long record_cycle;

    /* out-of-order open, worked out at the finish */
    long long open_lo;
    long long open_hi;
    int out_of_order_certain;
    int out_of_order_possible;

    /* Contents fixed by the first send, primary or copy, and the member
     * fragment of each port */
    int contents_fixed;
    int members[MAX_PORTS];
    int sends;

    /* primary and monitoring copy */
    int monitored;
    int primary_read;
    int copies;
    int copy_read;
    int copy_header_dest;
    long long copy_first;
    long long copy_last;

    int finished;
} model_event;

typedef struct {
    uint32_t words[4];
    int matched;
    int stat_epoch;
    long long cycle;
} model_record;

/* Cycles in which a port's tready was low, in time order */
typedef struct {
    long long *first;
    long long *last;
    int count;
    int capacity;
} stall_list;

typedef struct {
    int cls;
    uint32_t id;
    uint32_t bcid;
    int matched;
} expected_rejection;

/* A header or accept ID as the block saw it, unwrapped, for watermark clears */
typedef struct {
    int run;
    long long seq;
    long long cycle;
} seen_id;

/* Counter range: lo and hi in counts, hi may be NEVER_CYCLE for unbounded */
typedef struct {
    long long lo;
    long long hi;
} count_range;

#define STAT_PORT_COUNTERS 4
#define STAT_CLASS_COUNTERS 8
#define STAT_GLOBAL_COUNTERS 12
#define STAT_BUSY_COUNTERS 6
#define STAT_MONITOR_COUNTERS 3

typedef struct {
    count_range port[MAX_PORTS][STAT_PORT_COUNTERS];
    count_range cls[NUM_CLASSES][STAT_CLASS_COUNTERS];
    count_range global[STAT_GLOBAL_COUNTERS];
    count_range busy[STAT_BUSY_COUNTERS];
    count_range monitor[NUM_CLASSES][STAT_MONITOR_COUNTERS];
    long long port_total[MAX_PORTS];
    long long skips_total[NUM_CLASSES];
} stat_table;

typedef struct {
    int initialized;
    int num_ports;
    int num_dests;
    int num_cells;
    int num_handles;
    int num_cam;
    uint32_t port_mask;

    model_config shadow;
    model_config active;

    /* Shadow copy loaded in a drained cycle, active for transfers from that cycle */
    model_config loaded;
    int loaded_valid;
    long long loaded_cycle;
    int write_waiting;
    long long write_cycle;
    uint32_t busy_force;
    uint32_t irq_enable;
    uint32_t irq_cfg_reject;

    int run;
    int stat_epoch;
    int settled;

    /* trigger state per class */
    int newest_accept_valid[NUM_CLASSES];
    uint32_t newest_accept[NUM_CLASSES];

    /* Reference for unwrapping IDs: the newest ID of the run as the block
     * would move it, with the jump candidate that a far header leaves */
    int seen_valid;
    long long seen_newest;
    int jump_valid;
    long long jump_seq;
    int jump_port;

    /* Accepts of every run, and the IDs certain to have moved the newest ID,
     * which the finish rebuilds */
    seen_id *accepts;
    int accept_count;
    int accept_capacity;
    seen_id *seen;
    int seen_count;
    int seen_capacity;

    /* Earliest cycle in which each run can have set its newest ID, and the
     * first fragment of the current run */
    int run_fragment_start;
    long long *run_first_set;
    int run_capacity;

    /* input timing from the testbench */
    long long pending_word2[MAX_PORTS];
    stall_list stalls[MAX_PORTS];
    long long pending_record_cycle;

    /* unsupported configuration already reported, per class */
    int unsupported_reported[NUM_CLASSES];

    model_fragment *fragments;
    int fragment_count;
    int fragment_capacity;

    model_event *events;
    int event_count;
    int event_capacity;
    int *buckets;
    int bucket_count;

    model_record *records;
    int record_count;
    int record_capacity;
    int record_time_valid;
    uint32_t record_time;

    expected_rejection *rejections;
    int rejection_count;
    int rejection_capacity;

    /* output order per destination and class */
    int order_valid[NUM_DESTS][NUM_CLASSES];
    uint32_t order_last_id[NUM_DESTS][NUM_CLASSES];
    long long order_max_close_lo[NUM_DESTS][NUM_CLASSES];

    /* out-of-order counters of the last finish */
    int out_of_order_epoch;
    count_range out_of_order_opens;
    count_range out_of_order_full;

    /* memory faults and the interrupt causes they raise */
    long long ecc_corrected;
    long long ecc_uncorrectable;
    count_range leaked;
    uint32_t irq_memory;
    uint32_t irq_memory_maybe;

    /* ECC counts of the second read, and the freeing after both, of a
     * copied event, worked out at the finish */
    count_range ecc_extra_corrected;
    count_range ecc_extra_uncorrectable;

    /* Monitoring choice: the count of each class since its last choice, and
     * the chosen events, copies and monitored primaries since reset or run
     * start and since the last statistics clear */
    int mon_count[NUM_CLASSES];
    long long run_chosen[NUM_CLASSES];
    long long run_copies[NUM_CLASSES];
    long long run_monitored[NUM_CLASSES];
    long long stat_chosen[NUM_CLASSES];
    long long stat_copies[NUM_CLASSES];
    long long stat_monitored[NUM_CLASSES];
    int monitor_stats_inexact;
    int observed_skips_valid[NUM_CLASSES][2];
    uint32_t observed_skips[NUM_CLASSES][2];

    /* Spy registers as written, and what the model knows of the spy. The
     * spy may be armed from an ARM write until a DISARM write, and an event
     * counts as in flight from the freeze the testbench saw until the block
     * is known to be drained again. */
    uint32_t spy_mode;
    uint32_t spy_match;
    uint32_t spy_select;
    uint32_t spy_word;
    int spy_word_known;
    int spy_used;
    int spy_armed;
    int spy_frozen;
    int spy_held;
    int spy_irq_clear;
    int spy_misses_possible;
    int spy_ecc_open;
    int spy_event_valid;
    uint32_t spy_event_id;

    /* Faults in the frozen event after its send, the freezes seen, the spy
     * data reads since the last release, and the freeze whose ID was read */
    held_fault held_faults[HELD_FAULTS];
    int held_fault_count;
    int spy_freezes;
    long long spy_reads_since_release;
    int spy_event_freeze;

    /* counters known at the call */
    long long accepts_received;
    long long accepts_rejected[NUM_CLASSES];
    long long cfg_rejects;

    /* statistics */
    int stats_dirty;
    stat_table stats;
    stat_table finished_stats;
    int observed_valid[MAX_PORTS][STAT_PORT_COUNTERS];
    uint32_t observed[MAX_PORTS][STAT_PORT_COUNTERS];

    long long mismatches;
    char message[1024];
} model_state;

extern model_state evb_model;

/* evb_model.c */
void model_mismatch(const char *format, ...);
void *model_grow(void *items, int *capacity, int needed, size_t item_size);
void int_list_push(int_list *list, int value);
int id_newer(uint32_t a, uint32_t b);
int id_newer_or_equal(uint32_t a, uint32_t b);
int bit_count(uint32_t value);
uint32_t crc32_words(const uint32_t *words, int count);
long long model_unwrap(uint32_t id);
void model_note_accept(long long seq, long long cycle);
void model_note_header(const model_fragment *fragment);
long long model_newest_seen_by(int run, long long cycle);
long long model_run_first_set(int run);
long long fragment_judged_hi(const model_fragment *fragment);
int window_confirms(long long candidate_seq, int candidate_port, const model_fragment *header);
int model_find_event(int run, long long seq);
int model_get_event(int run, long long seq);
int model_find_event_id(int run, uint32_t id);
int event_closed_class(const model_event *event);
int first_filed(const model_event *event, int port);
int class_lossless(const model_config *config, int cls);
int class_id_ordered(const model_config *config, int cls);
int class_policy(const model_config *config, int cls);
int class_forward(const model_config *config, int cls);
uint32_t class_frag_max(const model_config *config, int cls);
void check_supported(int cls);
void fragment_apply_grant(model_fragment *fragment, const model_config *config, int cls);
const model_config *event_config(const model_event *event);
int event_class_mask(const model_event *event);
int port_expectation(const model_event *event, const model_fragment *fragment);
uint32_t class_expected(const model_config *config, int cls);
uint32_t config_dest_enable(const model_config *config);
int config_invalid(const model_config *config);
long long event_open_lo(const model_event *event);
long long fragment_lookup_lo(const model_fragment *fragment);
long long fragment_lookup_hi(const model_fragment *fragment);
void model_run_start(void);
void model_monitor_clear(void);
int model_any_fault(void);

/* evb_model_regs.c */
void model_registers_reset(void);
void model_stats_clear(void);
void model_config_advance(long long cycle);

/* evb_model_output.c */
int model_check_identity(int index, int cls, uint32_t bcid, const char *what);
int model_match_record(int index);
void model_spy_clear(void);
int model_spy_hold_fault(uint32_t id, int port, int kind, uint32_t position, uint32_t mask);
int held_fault_cuts(const held_fault *fault, uint32_t cell);
int held_cell_cut(const held_fault *fault, uint32_t cell);

/* evb_model_finish.c */
void model_compute_stats(void);
int port_stalled(int port, long long first, long long last);
int port_held(int port, long long first, long long last);
void model_mark_lookups(void);
void model_settle_out_of_order(void);
void model_check_window(void);

#endif
