/* Reference model state, input traffic and helpers */

#include <stdarg.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>
#include <zlib.h>

#define EVB_MODEL_NO_DPI
#include "evb_model.h"
#include "evb_model_internal.h"

model_state evb_model;

#define MAX_PRINTED_MISMATCHES 100

/* Mismatch reporting */

void model_mismatch(const char *format, ...)
{
    va_list args;

    va_start(args, format);
    vsnprintf(evb_model.message, sizeof evb_model.message, format, args);
    va_end(args);
    evb_model.mismatches++;
    if (evb_model.mismatches <= MAX_PRINTED_MISMATCHES) {
        printf("evb_model: mismatch: %s\n", evb_model.message);
    } else if (evb_model.mismatches == MAX_PRINTED_MISMATCHES + 1) {
        printf("evb_model: further mismatches are counted but not printed\n");
    }
    fflush(stdout);
}

const char *evb_model_message(void)
{
    return evb_model.message;
}

/* Small containers */

void *model_grow(void *items, int *capacity, int needed, size_t item_size)
{
    int size;
    void *grown;

    if (needed <= *capacity) {
        return items;
    }
    size = *capacity ? *capacity : 64;
    while (size < needed) {
        size *= 2;
    }
    grown = realloc(items, (size_t)size * item_size);
    if (!grown) {
        fprintf(stderr, "evb_model: out of memory\n");
        abort();
    }
    memset((char *)grown + (size_t)*capacity * item_size, 0,
           (size_t)(size - *capacity) * item_size);
    *capacity = size;
    return grown;
}

void int_list_push(int_list *list, int value)
{
    list->items = (int *)model_grow(list->items, &list->capacity, list->count + 1, sizeof(int));
    list->items[list->count++] = value;
}

/* Arithmetic helpers */

int id_newer(uint32_t a, uint32_t b)
{
    uint32_t difference = a - b;

    return difference != 0 && difference < 0x80000000u;
}

int id_newer_or_equal(uint32_t a, uint32_t b)
{
    return a == b || id_newer(a, b);
}

int bit_count(uint32_t value)
{
    int count = 0;

    while (value) {
        value &= value - 1;
        count++;
    }
    return count;
}

uint32_t crc32_words(const uint32_t *words, int count)
{
    uLong crc = crc32(0L, Z_NULL, 0);
    unsigned char bytes[4 * 64];
    int index = 0;

    /* Feed words as little-endian bytes in blocks */
    while (index < count) {
        int block = count - index < 64 ? count - index : 64;
        int k;

        for (k = 0; k < block; k++) {
            uint32_t word = words[index + k];
            bytes[4 * k] = (unsigned char)(word & 0xFF);
            bytes[4 * k + 1] = (unsigned char)((word >> 8) & 0xFF);
            bytes[4 * k + 2] = (unsigned char)((word >> 16) & 0xFF);
            bytes[4 * k + 3] = (unsigned char)((word >> 24) & 0xFF);
        }
        crc = crc32(crc, bytes, (uInt)(4 * block));
        index += block;
    }
    return (uint32_t)crc;
}

uint32_t evb_model_crc32_words(const uint32_t *words, int count)
{
    return crc32_words(words, count);
}

static uint8_t crc8_byte(uint8_t crc, uint8_t data)
{
    int bit;

    crc ^= data;
    for (bit = 0; bit < 8; bit++) {
        crc = (uint8_t)((crc & 0x80) ? (crc << 1) ^ 0x07 : crc << 1);
    }
    return crc;
}

int evb_model_header_check(int w0, int w1, int w2)
{
    uint32_t word1 = (uint32_t)w1;
    uint32_t word2 = (uint32_t)w2;
    uint8_t crc = 0;
    int shift;

    for (shift = 24; shift >= 0; shift -= 8) {
        crc = crc8_byte(crc, (uint8_t)(word1 >> shift));
    }
    for (shift = 24; shift >= 0; shift -= 8) {
        crc = crc8_byte(crc, (uint8_t)(word2 >> shift));
    }
    crc = crc8_byte(crc, (uint8_t)((uint32_t)w0 & 0xFF));
    return crc;
}

/* Configuration views */

int class_lossless(const model_config *config, int cls)
{
    return config->class_ctrl[cls] & 1;
}

int class_id_ordered(const model_config *config, int cls)
{
    return (config->class_ctrl[cls] >> 1) & 1;
}

int class_policy(const model_config *config, int cls)
{
    return (config->class_ctrl[cls] >> 2) & 3;
}

int class_forward(const model_config *config, int cls)
{
    return (config->class_ctrl[cls] >> 4) & 1;
}

uint32_t class_frag_max(const model_config *config, int cls)
{
    uint32_t cells = config->frag_max_cells[cls];

    /* Clamp an unsupported share so that the model stays defined */
    if (cells < 1) {
        cells = 1;
    }
    if (cells > MAX_PAYLOAD_WORDS / CELL_WORDS) {
        cells = MAX_PAYLOAD_WORDS / CELL_WORDS;
    }
    return cells;
}

/* Report traffic under a share that the specification does not support */
void check_supported(int cls)
{
    uint32_t cells = evb_model.active.frag_max_cells[cls];

    if (cells >= 1 && cells <= MAX_PAYLOAD_WORDS / CELL_WORDS) {
        return;
    }
    if (!evb_model.unsupported_reported[cls]) {
        evb_model.unsupported_reported[cls] = 1;
        model_mismatch("class %d carries traffic with FRAG_MAX_CELLS %u, which is not supported",
                       cls, cells);
    }
}

/* Stored words and truncation under the share of the class that takes the fragment */
void fragment_apply_grant(model_fragment *fragment, const model_config *config, int cls)
{
    uint32_t grant_cells = (fragment->length + CELL_WORDS - 1) / CELL_WORDS;
    uint32_t grant_words;

    if (grant_cells > class_frag_max(config, cls)) {
        grant_cells = class_frag_max(config, cls);
    }
    grant_words = grant_cells * CELL_WORDS;
    fragment->grant_cls = cls;
    fragment->stored = fragment->kept < grant_words ? fragment->kept : grant_words;
    fragment->truncated = fragment->length > grant_words;
}

/* Configuration an event was opened under. A record can be popped after a
 * later load, so it must be judged by this copy and not the active one. */
const model_config *event_config(const model_event *event)
{
    return event->config_valid ? &event->config_at_open : &evb_model.active;
}

uint32_t class_expected(const model_config *config, int cls)
{
    return config->expected[cls] & config->port_enable & evb_model.port_mask;
}

uint32_t config_dest_enable(const model_config *config)
{
    uint32_t mask = config->dest_enable & ((1u << evb_model.num_dests) - 1);

    return mask ? mask : 1u;
}

/* First fragment filed under an event for a port that was not dropped out of
 * window, -1 if none */
int first_filed(const model_event *event, int port)
{
    int k;

    for (k = 0; k < event->candidates[port].count; k++) {
        if (evb_model.fragments[event->candidates[port].items[k]].fate != FATE_OUT_OF_WINDOW) {
            return event->candidates[port].items[k];
        }
    }
    return -1;
}

/* Classes the event can have: known from its output or accept, else any opener's */
int event_class_mask(const model_event *event)
{
    int mask = 0;
    int port;

    if (event->sent) {
        return 1 << event->cls;
    }
    if (event->record_type) {
        return 1 << event->record_cls;
    }
    if (!event->data_driven && event->has_accept) {
        return 1 << event->accept_cls;
    }
    for (port = 0; port < MAX_PORTS; port++) {
        if (first_filed(event, port) >= 0) {
            mask |= 1 << evb_model.fragments[first_filed(event, port)].cls;
        }
    }
    return mask;
}

/* The expected ports come from the configuration at the fragment's transfer,
 * because a load after the drain can change them before the finish. */
int port_expectation(const model_event *event, const model_fragment *fragment)
{
    int mask = event_class_mask(event);
    int expected = 0;
    int unexpected = 0;
    int cls;

    for (cls = 0; cls < NUM_CLASSES; cls++) {
        if (!((mask >> cls) & 1)) {
            continue;
        }
        if ((fragment->class_expected[cls] >> fragment->port) & 1) {
            expected = 1;
        } else {
            unexpected = 1;
        }
    }
    if (expected && unexpected) {
        return PORT_MAYBE_EXPECTED;
    }
    return unexpected ? PORT_NOT_EXPECTED : PORT_EXPECTED;
}

int config_invalid(const model_config *config)
{
    long long total = 0;
    int cls;

    if (config->id_window < 1 || config->id_window > ID_WINDOW_MAX) {
        return 1;
    }

    /* Monitoring and the spy need caps within the buffer */
    if (config->mon_cells > (uint32_t)evb_model.num_cells ||
        config->spy_cells > (uint32_t)evb_model.num_cells) {
        return 1;
    }
    for (cls = 0; cls < NUM_CLASSES; cls++) {
        if (config->mon_prescale[cls] && !((config_dest_enable(config) >> config->mon_dest) & 1)) {
            return 1;
        }
    }
    for (cls = 0; cls < NUM_CLASSES; cls++) {
        long long reserved = config->reserved_cells[cls];
        uint32_t expected = class_expected(config, cls);

        if (class_lossless(config, cls) && expected) {
            long long maximum = (long long)class_frag_max(config, cls) * bit_count(expected);
            if (maximum > reserved) {
                reserved = maximum;
            }
        }
        total += reserved;
    }
    return total > evb_model.num_cells;
}

/* Unwrapped IDs
 * Each 32-bit ID is turned into a sequence number relative to the newest ID
 * of the run, so that an ID that comes round again after the 2^32 IDs wrap is
 * a new event. An ID exactly 2^31 away is not newer, so it is taken as the
 * older one. */

long long model_unwrap(uint32_t id)
{
    uint32_t ahead;

    if (!evb_model.seen_valid) {
        return (long long)id;
    }
    ahead = id - (uint32_t)evb_model.seen_newest;
    if (ahead < 0x80000000u) {
        return evb_model.seen_newest + (long long)ahead;
    }
    return evb_model.seen_newest - (ID_SPAN - (long long)ahead);
}

static void reference_move(long long seq)
{
    if (!evb_model.seen_valid || seq > evb_model.seen_newest) {
        evb_model.seen_newest = seq;
    }
    evb_model.seen_valid = 1;
}

/* Earliest cycle of each run in which its newest ID can have been set */
static long long *run_first_set_slot(int run)
{
    if (run >= evb_model.run_capacity) {
        int old = evb_model.run_capacity;
        int index;

        evb_model.run_first_set = (long long *)model_grow(
            evb_model.run_first_set, &evb_model.run_capacity, run + 1, sizeof(long long));
        for (index = old; index < evb_model.run_capacity; index++) {
            evb_model.run_first_set[index] = NEVER_CYCLE;
        }
    }
    return &evb_model.run_first_set[run];
}

/* The newest ID of the run can be set no earlier than the returned cycle. A
 * fragment still in flight may carry a header that agrees with a waiting one,
 * so its word 2 bounds the cycle as well. */
long long model_run_first_set(int run)
{
    long long first = *run_first_set_slot(run);
    int port;

    if (run != evb_model.run) {
        return first;
    }
    for (port = 0; port < MAX_PORTS; port++) {
        if (evb_model.pending_word2[port] >= 0 && evb_model.pending_word2[port] < first) {
            first = evb_model.pending_word2[port];
        }
    }
    return first;
}

/* Accepts of trigger-driven mode move the newest ID at once */
void model_note_accept(long long seq, long long cycle)
{
    seen_id *entry;
    long long *first = run_first_set_slot(evb_model.run);

    reference_move(seq);
    evb_model.accepts = (seen_id *)model_grow(evb_model.accepts, &evb_model.accept_capacity,
                                              evb_model.accept_count + 1, sizeof(seen_id));
    entry = &evb_model.accepts[evb_model.accept_count++];
    entry->run = evb_model.run;
    entry->seq = seq;
    entry->cycle = cycle;
    if (cycle < *first) {
        *first = cycle;
    }
}

/* A data-driven header that waits for agreement is judged once a header of
 * another port confirms it, so no earlier than the later lookup of the two, or
 * once its port has held it for ORPHAN_WAIT cycles */
static void note_agreement(const model_fragment *header)
{
    long long *first = run_first_set_slot(header->run);
    long long lookup = fragment_lookup_lo(header);
    int index;

    if (lookup + (long long)header->orphan_wait < *first) {
        *first = lookup + (long long)header->orphan_wait;
    }
    for (index = evb_model.run_fragment_start; index < evb_model.fragment_count; index++) {
        const model_fragment *other = &evb_model.fragments[index];
        long long distance = other->seq - header->seq;
        long long later;

        if (lookup >= *first) {
            return;
        }
        if (other == header || other->kind != KIND_CANDIDATE || !other->data_driven ||
            other->port == header->port || other->run != header->run) {
            continue;
        }
        if (distance < 0) {
            distance = -distance;
        }
        if (distance > (long long)header->id_window) {
            continue;
        }
        later = fragment_lookup_lo(other) > lookup ? fragment_lookup_lo(other) : lookup;
        if (later < *first) {
            *first = later;
        }
    }
}

/* A header confirms a jump candidate from another port within the window
 * either way, or from the candidate's own port when its class expects that
 * port alone and it lies 1 to ID_WINDOW ahead */
int window_confirms(long long candidate_seq, int candidate_port, const model_fragment *header)
{
    long long ahead = header->seq - candidate_seq;
    long long window = (long long)header->id_window;

    if (header->port != candidate_port) {
        return ahead >= -window && ahead <= window;
    }
    return header->class_single_port && ahead >= 1 && ahead <= window;
}

/* Move the unwrap reference as the block moves its newest ID. A data-driven
 * header far ahead moves it only when it confirms the previous far header, so
 * that a corrupted ID does not shift later IDs into another wrap. Headers in
 * trigger-driven mode never move it. */
void model_note_header(const model_fragment *header)
{
    long long ahead;

    if (!evb_model.seen_valid) {
        reference_move(header->seq);
    }
    if (!header->data_driven) {
        return;
    }
    note_agreement(header);
    ahead = header->seq - evb_model.seen_newest;
    if (ahead <= (long long)header->id_window) {
        reference_move(header->seq);
        return;
    }
    if (ahead <= ID_QUARTER && evb_model.jump_valid &&
        evb_model.jump_seq > evb_model.seen_newest &&
        window_confirms(evb_model.jump_seq, evb_model.jump_port, header)) {
        reference_move(header->seq);
        evb_model.jump_valid = 0;
        return;
    }
    evb_model.jump_valid = 1;
    evb_model.jump_seq = header->seq;
    evb_model.jump_port = header->port;
}

/* Newest ID of a run certainly moved in or before a cycle, -NEVER_CYCLE if none */
long long model_newest_seen_by(int run, long long cycle)
{
    long long newest = -NEVER_CYCLE;
    int index;

    for (index = 0; index < evb_model.seen_count; index++) {
        const seen_id *entry = &evb_model.seen[index];

        if (entry->run == run && entry->cycle <= cycle && entry->seq > newest) {
            newest = entry->seq;
        }
    }
    return newest;
}

/* Class under which a closed event is remembered, -1 if it has not closed */
int event_closed_class(const model_event *event)
{
    if (event->sent) {
        return event->cls;
    }
    if (event->record_type == 1) {
        return event->record_cls;
    }
    return -1;
}

/* Event lookup by run and unwrapped ID */

static unsigned event_hash(int run, long long seq)
{
    uint32_t key = (uint32_t)seq * 2654435761u ^ (uint32_t)run * 40503u;

    return key % (unsigned)evb_model.bucket_count;
}

int model_find_event(int run, long long seq)
{
    int index;

    if (!evb_model.bucket_count) {
        return -1;
    }
    index = evb_model.buckets[event_hash(run, seq)];
    while (index >= 0) {
        if (evb_model.events[index].seq == seq && evb_model.events[index].run == run) {
            return index;
        }
        index = evb_model.events[index].next_in_bucket;
    }
    return -1;
}

/* Event of a 32-bit ID that the block reports, taken near the newest ID */
int model_find_event_id(int run, uint32_t id)
{
    return model_find_event(run, model_unwrap(id));
}

static void rehash_events(void)
{
    int count = evb_model.bucket_count ? evb_model.bucket_count * 4 : 4096;
    int index;

    free(evb_model.buckets);
    evb_model.buckets = (int *)malloc((size_t)count * sizeof(int));
    evb_model.bucket_count = count;
    for (index = 0; index < count; index++) {
        evb_model.buckets[index] = -1;
    }
    for (index = 0; index < evb_model.event_count; index++) {
        model_event *event = &evb_model.events[index];
        unsigned bucket = event_hash(event->run, event->seq);

        event->next_in_bucket = evb_model.buckets[bucket];
        evb_model.buckets[bucket] = index;
    }
}

int model_get_event(int run, long long seq)
{
    int index = model_find_event(run, seq);
    model_event *event;
    unsigned bucket;
    int port;

    if (index >= 0) {
        return index;
    }
    if (evb_model.event_count + 1 > evb_model.bucket_count) {
        rehash_events();
    }
    evb_model.events = (model_event *)model_grow(evb_model.events, &evb_model.event_capacity,
                                                 evb_model.event_count + 1, sizeof(model_event));
    index = evb_model.event_count++;
    event = &evb_model.events[index];
    memset(event, 0, sizeof *event);
    event->id = (uint32_t)seq;
    event->seq = seq;
    event->run = run;
    event->data_driven = evb_model.active.mode & 1;
    event->close_lo = NEVER_CYCLE;
    event->close_hi = NEVER_CYCLE;
    event->sent_first = -1;
    event->sent_last = -1;
    event->record_cycle = -1;
    event->dest = -1;
    event->cls = -1;
    event->record_cls = -1;
    event->copy_header_dest = -1;
    event->copy_first = -1;
    event->copy_last = -1;
    for (port = 0; port < MAX_PORTS; port++) {
        event->members[port] = -1;
    }
    bucket = event_hash(run, seq);
    event->next_in_bucket = evb_model.buckets[bucket];
    evb_model.buckets[bucket] = index;
    return index;
}

/* Earliest cycle at which an event can have opened */
long long event_open_lo(const model_event *event)
{
    long long earliest = NEVER_CYCLE;
    int port;

    if (!event->data_driven && event->has_accept) {
        return event->accept_cycle;
    }
    for (port = 0; port < MAX_PORTS; port++) {
        int k;

        for (k = 0; k < event->candidates[port].count; k++) {
            const model_fragment *fragment =
                &evb_model.fragments[event->candidates[port].items[k]];
            long long lookup = fragment_lookup_lo(fragment);

            if (fragment->fate != FATE_OUT_OF_WINDOW && lookup < earliest) {
                earliest = lookup;
            }
        }
    }

    /* A data-driven header waits for agreement until the newest ID is set */
    if (event->data_driven && earliest != NEVER_CYCLE) {
        long long first_set = model_run_first_set(event->run);

        if (first_set != NEVER_CYCLE && first_set > earliest) {
            earliest = first_set;
        }
    }
    return earliest;
}

/* Earliest lookup of a header: the transfer of its word 2 */
long long fragment_lookup_lo(const model_fragment *fragment)
{
    return fragment->word2_cycle >= 0 ? fragment->word2_cycle : fragment->first_cycle + 2;
}

/* Latest lookup of a header. A header whose port kept tready high after its
 * word 2 was not answered retry, so its lookup ended in time. A header that
 * may have been answered retry is judged again when it is sent again, which
 * can be any time later. */
long long fragment_lookup_hi(const model_fragment *fragment)
{
    if (fragment->word2_cycle < 0) {
        return fragment->last_cycle + CLOSE_MARGIN;
    }
    return fragment->lookup_held ? NEVER_CYCLE : fragment->word2_cycle + LOOKUP_LATENCY;
}

/* Latest final answer to a header. A port takes the word at the trailer
 * position only after the answer, so a fragment that did not end early was
 * answered before its last word. */
long long fragment_judged_hi(const model_fragment *fragment)
{
    long long hi = fragment_lookup_hi(fragment);

    if (fragment->received >= fragment->length && fragment->last_cycle < hi) {
        hi = fragment->last_cycle;
    }
    return hi;
}

/* Input timing reported by the testbench */

void evb_model_fragment_header(int port, long long word2_cycle)
{
    if (port >= 0 && port < MAX_PORTS) {
        evb_model.pending_word2[port] = word2_cycle;
    }
}

void evb_model_port_stall(int port, long long first_cycle, long long last_cycle)
{
    stall_list *list;

    if (port < 0 || port >= MAX_PORTS || last_cycle < first_cycle) {
        return;
    }
    list = &evb_model.stalls[port];
    if (list->count + 1 > list->capacity) {
        int capacity = list->capacity;

        list->first = (long long *)model_grow(list->first, &capacity, list->count + 1,
                                              sizeof(long long));
        capacity = list->capacity;
        list->last = (long long *)model_grow(list->last, &capacity, list->count + 1,
                                             sizeof(long long));
        list->capacity = capacity;
    }
    list->first[list->count] = first_cycle;
    list->last[list->count] = last_cycle;
    list->count++;
}

void evb_model_record_cycle(long long cycle)
{
    evb_model.pending_record_cycle = cycle;
}

/* Whether a port's tready was low in any cycle from first to last */
int port_stalled(int port, long long first, long long last)
{
    const stall_list *list = &evb_model.stalls[port];
    int low = 0;
    int high = list->count;

    /* Find the first run that ends at or after first */
    while (low < high) {
        int middle = (low + high) / 2;

        if (list->last[middle] < first) {
            low = middle + 1;
        } else {
            high = middle;
        }
    }
    return low < list->count && list->first[low] <= last;
}

/* Whether a port's tready was low in every cycle from first to last */
int port_held(int port, long long first, long long last)
{
    const stall_list *list = &evb_model.stalls[port];
    int low = 0;
    int high = list->count;

    while (low < high) {
        int middle = (low + high) / 2;

        if (list->last[middle] < first) {
            low = middle + 1;
        } else {
            high = middle;
        }
    }
    return low < list->count && list->first[low] <= first && list->last[low] >= last;
}

/* Setup and reset */

static void free_traffic(void)
{
    int index;

    for (index = 0; index < evb_model.fragment_count; index++) {
        free(evb_model.fragments[index].payload);
    }
    for (index = 0; index < evb_model.event_count; index++) {
        int port;

        for (port = 0; port < MAX_PORTS; port++) {
            free(evb_model.events[index].candidates[port].items);
        }
    }
    for (index = 0; index < MAX_PORTS; index++) {
        free(evb_model.stalls[index].first);
        free(evb_model.stalls[index].last);
        evb_model.pending_word2[index] = -1;
    }
    memset(evb_model.stalls, 0, sizeof evb_model.stalls);
    evb_model.pending_record_cycle = -1;
    free(evb_model.fragments);
    free(evb_model.events);
    free(evb_model.buckets);
    free(evb_model.records);
    free(evb_model.rejections);
    free(evb_model.seen);
    free(evb_model.accepts);
    free(evb_model.run_first_set);
    evb_model.seen = NULL;
    evb_model.seen_count = evb_model.seen_capacity = 0;
    evb_model.accepts = NULL;
    evb_model.accept_count = evb_model.accept_capacity = 0;
    evb_model.run_first_set = NULL;
    evb_model.run_capacity = 0;
    evb_model.fragments = NULL;
    evb_model.events = NULL;
    evb_model.buckets = NULL;
    evb_model.records = NULL;
    evb_model.rejections = NULL;
    evb_model.fragment_count = evb_model.fragment_capacity = 0;
    evb_model.event_count = evb_model.event_capacity = 0;
    evb_model.bucket_count = 0;
    evb_model.record_count = evb_model.record_capacity = 0;
    evb_model.rejection_count = evb_model.rejection_capacity = 0;
}

/* Reset and a run start clear the choice counts */
void model_monitor_clear(void)
{
    memset(evb_model.mon_count, 0, sizeof evb_model.mon_count);
    memset(evb_model.run_chosen, 0, sizeof evb_model.run_chosen);
    memset(evb_model.run_copies, 0, sizeof evb_model.run_copies);
    memset(evb_model.run_monitored, 0, sizeof evb_model.run_monitored);
}

static void clear_run_state(void)
{
    model_monitor_clear();
    memset(evb_model.newest_accept_valid, 0, sizeof evb_model.newest_accept_valid);
    memset(evb_model.order_valid, 0, sizeof evb_model.order_valid);
    evb_model.seen_valid = 0;
    evb_model.jump_valid = 0;
    evb_model.run_fragment_start = evb_model.fragment_count;
}

void evb_model_reset(void)
{
    model_spy_clear();
    free_traffic();
    clear_run_state();
    evb_model.run++;
    evb_model.record_time_valid = 0;
    evb_model.settled = 1;
    model_registers_reset();
    model_stats_clear();
}

void evb_model_init(int num_ports, int num_dests, int num_cells, int num_handles)
{
    free_traffic();
    memset(&evb_model, 0, sizeof evb_model);
    evb_model.initialized = 1;
    evb_model.num_ports = num_ports < 1 ? 1 : num_ports > MAX_PORTS ? MAX_PORTS : num_ports;
    evb_model.num_dests = num_dests < 1 ? 1 : num_dests > NUM_DESTS ? NUM_DESTS : num_dests;
    evb_model.num_cells = num_cells;
    evb_model.num_handles = num_handles;
    evb_model.num_cam = num_handles <= 8 ? 2 : 8;
    evb_model.port_mask = evb_model.num_ports == 32 ? 0xFFFFFFFFu : (1u << evb_model.num_ports) - 1;
    printf("evb_model: %d ports, %d destinations, %d cells, %d handles\n", evb_model.num_ports,
           evb_model.num_dests, num_cells, num_handles);
    evb_model_reset();
}

/* Some fragment of the run carries a memory fault */
int model_any_fault(void)
{
    int index;

    for (index = evb_model.run_fragment_start; index < evb_model.fragment_count; index++) {
        if (evb_model.fragments[index].fault_kind != FAULT_NONE) {
            return 1;
        }
    }
    return 0;
}

/* Run start from the register model */
void model_run_start(void)
{
    clear_run_state();
    evb_model.run++;
}

/* An accept meets an open or remembered event of the same ID. A remembered
 * event of an earlier wrap was forgotten before its ID came round, because
 * the newest ID moved 2^31 past it on the way. */
static int accept_meets_event(long long seq)
{
    int index = model_find_event(evb_model.run, seq);
    const model_event *event;

    if (index < 0) {
        return 0;
    }
    event = &evb_model.events[index];
    if (event->has_accept && !event->data_driven) {
        return 1;
    }
    return event->data_driven && event_closed_class(event) >= 0;
}

/* Trigger accepts */

void evb_model_accept(long long word, long long cycle)
{
    uint64_t bits = (uint64_t)word;
    uint32_t id = (uint32_t)(bits & 0xFFFFFFFFu);
    uint32_t bcid = (uint32_t)((bits >> 32) & 0xFFF);
    int cls = (int)((bits >> 44) & 3);
    long long seq;
    int index;
    model_event *event;

    model_config_advance(cycle);
    evb_model.settled = 0;
    evb_model.stats_dirty = 1;
    evb_model.accepts_received++;

    /* An accept of data-driven mode is only counted */
    if (evb_model.active.mode & 1) {
        return;
    }
    seq = model_unwrap(id);
    model_note_accept(seq, cycle);
    check_supported(cls);

    /* Reject an accept that is not newer than its class, or that meets an
     * open or remembered event of the same ID */
    if ((evb_model.newest_accept_valid[cls] && !id_newer(id, evb_model.newest_accept[cls])) ||
        accept_meets_event(seq)) {
        expected_rejection *rejection;

        evb_model.rejections = (expected_rejection *)model_grow(
            evb_model.rejections, &evb_model.rejection_capacity, evb_model.rejection_count + 1,
            sizeof(expected_rejection));
        rejection = &evb_model.rejections[evb_model.rejection_count++];
        rejection->cls = cls;
        rejection->id = id;
        rejection->bcid = bcid;
        rejection->matched = 0;
        evb_model.accepts_rejected[cls]++;
        return;
    }
    evb_model.newest_accept_valid[cls] = 1;
    evb_model.newest_accept[cls] = id;

    /* Open the event */
    index = model_get_event(evb_model.run, seq);
    event = &evb_model.events[index];
    event->data_driven = 0;
    event->has_accept = 1;
    event->accept_cls = cls;
    event->accept_bcid = bcid;
    event->hint = (int)((bits >> 46) & 3);
    event->hint_valid = (int)((bits >> 48) & 1);
    event->accept_cycle = cycle;
    event->accept_stat_epoch = evb_model.stat_epoch;
    event->config_at_open = evb_model.active;
    event->config_valid = 1;
    event->expected_at_open = class_expected(&evb_model.active, cls);
    event->lossless = class_lossless(&evb_model.active, cls);
    event->forward = class_forward(&evb_model.active, cls);
    event->id_ordered = class_id_ordered(&evb_model.active, cls);
    event->timeout = evb_model.active.timeout[cls];
}

/* Fragments */

static int framing_error(const uint32_t *words, int count)
{
    uint32_t word0;
    uint32_t word2;

    if (count < 4) {
        return 1;
    }
    word0 = words[0];
    word2 = words[2];
    if ((word0 >> 16) != 0xEB1D) {
        return 1;
    }
    if (word0 & 0xFC) {
        return 1;
    }
    if (word2 & 0xE000F000u) {
        return 1;
    }
    if (((word2 >> 16) & 0x1FFF) > MAX_PAYLOAD_WORDS) {
        return 1;
    }
    if ((uint32_t)evb_model_header_check((int)words[0], (int)words[1], (int)words[2]) !=
        ((word0 >> 8) & 0xFF)) {
        return 1;
    }
    return 0;
}

void evb_model_fragment_words(int port, const uint32_t *words, int count,
                              long long first_cycle, long long last_cycle)
{
    model_fragment *fragment;
    int index;
    int cls;

    model_config_advance(first_cycle);
    evb_model.settled = 0;
    evb_model.stats_dirty = 1;
    if (port < 0 || port >= evb_model.num_ports) {
        model_mismatch("fragment on port %d, which the build does not have", port);
        return;
    }
    evb_model.fragments = (model_fragment *)model_grow(
        evb_model.fragments, &evb_model.fragment_capacity, evb_model.fragment_count + 1,
        sizeof(model_fragment));
    index = evb_model.fragment_count++;
    fragment = &evb_model.fragments[index];
    memset(fragment, 0, sizeof *fragment);
    fragment->port = port;
    fragment->first_cycle = first_cycle;
    fragment->last_cycle = last_cycle;
    fragment->run = evb_model.run;
    fragment->stat_epoch = evb_model.stat_epoch;
    fragment->event = -1;
    fragment->word2_cycle = evb_model.pending_word2[port];
    fragment->lookup_held = 1;
    fragment->data_driven = (int)(evb_model.active.mode & 1);
    fragment->id_window = evb_model.active.id_window;
    fragment->orphan_wait = evb_model.active.orphan_wait;
    evb_model.pending_word2[port] = -1;
    if (fragment->word2_cycle < first_cycle || fragment->word2_cycle > last_cycle) {
        fragment->word2_cycle = -1;
    }

    /* Drop every fragment of a disabled port */
    if (!((evb_model.active.port_enable >> port) & 1)) {
        fragment->kind = KIND_DISABLED;
        fragment->disposition = DISP_DISABLED;
        return;
    }

    if (framing_error(words, count)) {
        fragment->kind = KIND_FRAMING;
        fragment->disposition = DISP_FRAMING;
        return;
    }

    /* Decode the header */
    fragment->cls = (int)(words[0] & 3);
    fragment->id = words[1];
    fragment->bcid = words[2] & 0xFFF;
    fragment->length = (words[2] >> 16) & 0x1FFF;

    /* Keep the payload and work out the flags */
    {
        uint32_t trailer = words[count - 1];

        fragment->received = (uint32_t)(count - 4);
        fragment->kept = fragment->received < fragment->length ? fragment->received
                                                               : fragment->length;
        fragment->crc_error = crc32_words(words, count - 1) != trailer;
        fragment->length_error = fragment->received != fragment->length;
        fragment->bcid_range = fragment->bcid > (evb_model.active.bcid_max & 0xFFF);
        fragment_apply_grant(fragment, &evb_model.active, fragment->cls);
        if (fragment->kept) {
            fragment->payload = (uint32_t *)malloc(fragment->kept * sizeof(uint32_t));
            memcpy(fragment->payload, words + 3, fragment->kept * sizeof(uint32_t));
        }
    }

    for (cls = 0; cls < NUM_CLASSES; cls++) {
        fragment->class_expected[cls] = class_expected(&evb_model.active, cls);
    }
    fragment->class_expects_port = (int)((fragment->class_expected[fragment->cls] >> port) & 1);
    fragment->class_single_port = bit_count(class_expected(&evb_model.active, fragment->cls)) == 1;

    /* File it under its event. Whether it repeats the port's previous accepted ID
     * depends on the fate of earlier fragments, so the finish decides that. */
    fragment->kind = KIND_CANDIDATE;
    fragment->fate = FATE_OPEN;
    fragment->seq = model_unwrap(fragment->id);
    model_note_header(fragment);
    {
        int event_index = model_get_event(evb_model.run, fragment->seq);
        model_event *event = &evb_model.events[event_index];
        int first = 1;
        int k;

        for (k = 0; k < MAX_PORTS; k++) {
            if (event->candidates[k].count) {
                first = 0;
            }
        }
        if (event->has_accept && !event->data_driven) {
            fragment_apply_grant(fragment, &evb_model.active, event->accept_cls);
        } else {
            check_supported(fragment->cls);
        }
        if (first && !event->has_accept && event->data_driven) {
            event->config_at_open = evb_model.active;
            event->config_valid = 1;
            event->expected_at_open = class_expected(&evb_model.active, fragment->cls);
            event->lossless = class_lossless(&evb_model.active, fragment->cls);
            event->forward = class_forward(&evb_model.active, fragment->cls);
            event->id_ordered = class_id_ordered(&evb_model.active, fragment->cls);
            event->timeout = evb_model.active.timeout[fragment->cls];
        }
        fragment->event = event_index;
        int_list_push(&event->candidates[port], index);
    }
}

/* Memory faults */

int evb_model_memory_fault(int kind, int port, int event_id, int position, int mask)
{
    int index = model_find_event_id(evb_model.run, (uint32_t)event_id);
    model_event *event;
    model_fragment *fragment = NULL;
    int copy_pending;
    int held;
    int k;

    if (kind < FAULT_CORRECTED || kind > FAULT_LINK_CORRECTED || port < 0 ||
        port >= MAX_PORTS || index < 0) {
        model_mismatch("memory fault of kind %d for port %d event %u has no stored fragment",
                       kind, port, (uint32_t)event_id);
        return 1;
    }
    event = &evb_model.events[index];
    evb_model.settled = 0;
    evb_model.stats_dirty = 1;
    for (k = 0; k < event->candidates[port].count && !fragment; k++) {
        model_fragment *candidate = &evb_model.fragments[event->candidates[port].items[k]];

        if (candidate->fate == FATE_OPEN) {
            fragment = candidate;
        }
    }

    /* A sent event still holds its cells while its copy or primary may read them */
    copy_pending = event->sent && event->sends < 2 && evb_model.active.mon_prescale[event->cls] &&
                   event->dest != (int)evb_model.active.mon_dest;
    if (!fragment && event->contents_fixed && event->members[port] >= 0 &&
        evb_model.fragments[event->members[port]].fault_kind == FAULT_NONE &&
        (event->sends == 2 || !event->sent || copy_pending)) {
        fragment = &evb_model.fragments[event->members[port]];
    }

    /* The frozen event keeps its cells after its send until the release */
    if (!fragment && event->sent && !copy_pending && evb_model.spy_frozen) {
        held = model_spy_hold_fault((uint32_t)event_id, port, kind, (uint32_t)position,
                                    (uint32_t)mask);
        if (held != 0) {
            return held < 0;
        }
    }
    if (!fragment) {
        model_mismatch("memory fault of kind %d for port %d event %u: no stored fragment", kind,
                       port, (uint32_t)event_id);
        return 1;
    }
    fragment->fault_kind = kind;
    fragment->fault_position = (uint32_t)position;
    fragment->fault_mask = (uint32_t)mask;
    fragment->fault_after = event->contents_fixed ? event->sends : 0;
    fragment->fault_stat_epoch = evb_model.stat_epoch;
    fragment->fault_reads = 0;

    /* A fault after the first send is counted at the finish, by the reads that met it */
    if (fragment->fault_after == 0) {
        if (kind == FAULT_CORRECTED || kind == FAULT_LINK_CORRECTED) {
            evb_model.ecc_corrected++;
        } else {
            evb_model.ecc_uncorrectable++;
        }
    }
    return 0;
}

long long evb_model_event_deadline(int event_id, int cls)
{
    int index = model_find_event_id(evb_model.run, (uint32_t)event_id);
    long long open;

    if (index < 0 || cls < 0 || cls >= NUM_CLASSES) {
        return -1;
    }
    open = event_open_lo(&evb_model.events[index]);
    if (open == NEVER_CYCLE) {
        return -1;
    }
    return open + (long long)(event_config(&evb_model.events[index])->timeout[cls] & 0x3FFFFFF);
}
