/* End-of-traffic checks and statistics */

#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#define EVB_MODEL_NO_DPI
#include "evb_model.h"
#include "evb_model_internal.h"

/* Counters touched by a fragment */
enum fragment_counter {
    COUNT_ACCEPTED,
    COUNT_DROPPED,
    COUNT_FLAGGED,
    COUNT_FRAMING,
    COUNT_LATE,
    COUNT_ORPHAN,
    COUNT_DUPLICATE,
    COUNT_TRUNCATED,
    COUNT_OUT_OF_WINDOW,
    FRAGMENT_COUNTERS
};

/* Class counter slots */
enum class_counter {
    CLASS_OPENED,
    CLASS_SENT,
    CLASS_TIMED_OUT,
    CLASS_REFUSED,
    CLASS_LATE,
    CLASS_ORPHAN,
    CLASS_DUPLICATE,
    CLASS_REJECTED
};

/* Global counter slots */
enum global_counter {
    GLOBAL_ECC_CORRECTED,
    GLOBAL_ECC_UNCORRECTABLE,
    GLOBAL_DOUBLE_FREES,
    GLOBAL_LEAKED_CELLS,
    GLOBAL_RECORDS_LOST,
    GLOBAL_CFG_REJECTS,
    GLOBAL_TRUNCATED,
    GLOBAL_ACCEPTS_RECEIVED,
    GLOBAL_OUT_OF_ORDER_OPENS,
    GLOBAL_OUT_OF_ORDER_FULL,
    GLOBAL_OUT_OF_WINDOW,
    GLOBAL_SPY_MISSES
};

#define EFFECT_NONE 0
#define EFFECT_ALWAYS 1
#define EFFECT_MAYBE 2

static int has_outcome(const model_event *event)
{
    return event->sent || event->record_type == 1;
}

/* Events with an outcome in the order of their earliest close and of their
 * earliest open, for the watermark and the newest opened ID of a class. Both
 * move only forward, so they are folded in time order. */
static int *close_order;
static int *open_order;
static long long *open_time;
static int close_count;
static int open_count;
static long long *sort_close_time;
static const long long *sort_keys;

static int compare_keys(const void *a, const void *b)
{
    long long left = sort_keys[*(const int *)a];
    long long right = sort_keys[*(const int *)b];

    return left < right ? -1 : left > right;
}

/* Class of the first fragment filed under an event */
static int event_first_class(const model_event *event)
{
    int port;

    for (port = 0; port < MAX_PORTS; port++) {
        if (first_filed(event, port) >= 0) {
            return evb_model.fragments[first_filed(event, port)].cls;
        }
    }
    return event->has_accept ? event->accept_cls : -1;
}

static void sort_outcomes(void)
{
    long long *close_time;
    int index;

    close_order = (int *)calloc((size_t)evb_model.event_count + 1, sizeof(int));
    open_order = (int *)calloc((size_t)evb_model.event_count + 1, sizeof(int));
    open_time = (long long *)calloc((size_t)evb_model.event_count + 1, sizeof(long long));
    close_time = (long long *)calloc((size_t)evb_model.event_count + 1, sizeof(long long));
    close_count = 0;
    open_count = 0;
    for (index = 0; index < evb_model.event_count; index++) {
        const model_event *event = &evb_model.events[index];

        open_time[index] = event_open_lo(event);
        close_time[index] = event->close_lo;

        /* A lossy event that may have been dropped at its open closes there */
        if (!has_outcome(event) && !event->lossless && (event->data_driven || event->has_accept) &&
            open_time[index] != NEVER_CYCLE) {
            close_time[index] = open_time[index];
            close_order[close_count++] = index;
        }
        if (has_outcome(event)) {
            close_order[close_count++] = index;
            open_order[open_count++] = index;
        }
    }
    sort_keys = close_time;
    qsort(close_order, (size_t)close_count, sizeof(int), compare_keys);
    sort_keys = open_time;
    qsort(open_order, (size_t)open_count, sizeof(int), compare_keys);
    sort_close_time = close_time;
}

static void free_outcomes(void)
{
    free(close_order);
    free(open_order);
    free(open_time);
    free(sort_close_time);
    close_order = open_order = NULL;
    open_time = sort_close_time = NULL;
}

/* Newest ID of the fragment's class over the closes or opens that may come before its lookup */
static int fold_newest(const model_fragment *fragment, int closes, long long *newest)
{
    long long until = fragment_lookup_hi(fragment);
    int have = 0;
    int k;

    for (k = 0; k < (closes ? close_count : open_count); k++) {
        int index = closes ? close_order[k] : open_order[k];
        const model_event *event = &evb_model.events[index];
        long long time = closes ? sort_close_time[index] : open_time[index];
        int cls = has_outcome(event) ? event->cls : event_first_class(event);

        if (time > until) {
            break;
        }
        if (event->run != fragment->run || cls != fragment->cls) {
            continue;
        }

        /* The header that met a dropped event first was not late by that drop */
        if (closes && !has_outcome(event) && index == fragment->event &&
            fragment_lookup_lo(fragment) <= open_time[index]) {
            continue;
        }
        if (!have || event->seq > *newest) {
            *newest = event->seq;
            have = 1;
        }
    }
    return have;
}

/* Newest ID that the block had certainly seen when a header was looked up */
static long long newest_seen_at(const model_fragment *fragment)
{
    return model_newest_seen_by(fragment->run, fragment_lookup_lo(fragment) - CLEAR_LATENCY);
}

/* The class's watermark may have reached the fragment's ID before its lookup.
 * A watermark 2^31 or more behind reads as newer in serial arithmetic, but it
 * is cleared once the newest ID is 2^30 ahead of it, which may not have
 * happened yet at the lookup. */
static int late_by_watermark(const model_fragment *fragment)
{
    long long watermark = 0;

    if (!fold_newest(fragment, 1, &watermark)) {
        return 0;
    }
    if (watermark >= fragment->seq) {
        return 1;
    }
    return id_newer_or_equal((uint32_t)watermark, fragment->id) &&
           newest_seen_at(fragment) - watermark <= ID_QUARTER;
}

/* The class's newest opened ID may have been more than 2^30 ahead at the lookup */
static int late_by_span(const model_fragment *fragment)
{
    long long newest = 0;
    long long ahead;

    if (!fold_newest(fragment, 0, &newest)) {
        return 0;
    }
    ahead = newest - fragment->seq;
    return ahead > ID_QUARTER && ahead < ID_HALF;
}

/* Latest cycle by which an event had certainly closed */
static long long event_close_hi(const model_event *event)
{
    if (event->record_type == 1 && event->record_cycle >= 0 &&
        event->record_cycle < event->close_hi) {
        return event->record_cycle;
    }
    return event->close_hi;
}

/* An earlier fragment of the same port was accepted into this event */
static int member_before(const model_fragment *fragment, int fragment_index)
{
    const int_list *list = &evb_model.events[fragment->event].candidates[fragment->port];
    int k;

    for (k = 0; k < list->count && list->items[k] != fragment_index; k++) {
        int fate = evb_model.fragments[list->items[k]].fate;

        if (fate == FATE_SENT || fate == FATE_DISCARDED) {
            return 1;
        }
    }
    return 0;
}

/* Lateness at lookup by the fragment's own class, which counts it there */
static int classify_late(model_fragment *fragment, int possible)
{
    if (late_by_watermark(fragment) || late_by_span(fragment)) {
        possible |= DISP_LATE_LOOKUP;
        fragment->late_classes |= 1 << fragment->cls;
    }
    return possible;
}

/* A header after its event closed is late under the event's class. It was
 * accepted and then late at the close only if it may have been looked up
 * before the close. */
static int classify_after_close(model_fragment *fragment, const model_event *event, int possible)
{
    if (event->close_lo > fragment->last_cycle + CLOSE_MARGIN) {
        return possible;
    }
    possible |= DISP_LATE_LOOKUP;
    fragment->late_classes |= 1 << event_closed_class(event);
    if (fragment_lookup_lo(fragment) <= event_close_hi(event)) {
        possible |= DISP_LATE_CLOSE;
    }
    return possible;
}

/* Outcomes of a fragment from a port that its event's class does not expect */
static int classify_unexpected(model_fragment *fragment)
{
    const model_event *event = &evb_model.events[fragment->event];
    int possible = 0;

    if (event->data_driven || event->has_accept) {
        possible |= DISP_UNEXPECTED;
    }
    /* Such a fragment is never accepted, so it cannot be late at the close */
    if (has_outcome(event)) {
        possible = classify_after_close(fragment, event, possible) & ~DISP_LATE_CLOSE;
    }
    possible = classify_late(fragment, possible);
    if (!has_outcome(event) && !event->lossless && (event->data_driven || event->has_accept)) {
        possible |= DISP_REFUSED;
    }
    return possible;
}

/* Outcomes that explain a fragment that is in no event and no record, 0 if none */
static int classify_unaccounted(model_fragment *fragment, int fragment_index)
{
    model_event *event = &evb_model.events[fragment->event];
    int expectation = port_expectation(event, fragment);
    int possible = 0;

    if (expectation == PORT_MAYBE_EXPECTED) {
        return DISP_ANY;
    }
    if (expectation == PORT_NOT_EXPECTED) {
        return classify_unexpected(fragment);
    }

    if (member_before(fragment, fragment_index)) {
        /* A second header of the port is a duplicate only while its event is open */
        if (!has_outcome(event) || fragment_lookup_lo(fragment) <= event_close_hi(event)) {
            possible |= DISP_DUPLICATE;
        }
        if (event->close_lo <= fragment->last_cycle + CLOSE_MARGIN) {
            possible |= DISP_LATE_LOOKUP;
            if (has_outcome(event)) {
                fragment->late_classes |= 1 << event_closed_class(event);
                possible = classify_late(fragment, possible);
            }
        }
    } else if (has_outcome(event)) {
        possible = classify_after_close(fragment, event, possible);
        possible = classify_late(fragment, possible);
    } else {
        if (!event->data_driven && event->has_accept && event->lossless) {
            /* Reported as a missing event */
            return DISP_ANY;
        }
        if (!event->lossless && (event->data_driven || event->has_accept)) {
            possible |= DISP_REFUSED;
        }
        possible = classify_late(fragment, possible);
    }
    return possible;
}

static void report_unexplained(const model_fragment *fragment)
{
    const model_event *event = &evb_model.events[fragment->event];

    if (!event->data_driven && !event->has_accept) {
        model_mismatch("port %d event %u (cycle %lld): orphan fragment without an orphan record",
                       fragment->port, fragment->id, fragment->first_cycle);
    } else {
        model_mismatch("port %d event %u (cycles %lld to %lld): fragment is in no event or "
                       "record and cannot have been late",
                       fragment->port, fragment->id, fragment->first_cycle, fragment->last_cycle);
    }
}

/* Previous accepted ID of a port, with the fragments that may have replaced it */
typedef struct {
    int run;
    int known_valid;
    uint32_t known_id;
    int_list possible;
} port_history;

enum repeat_state {
    REPEAT_NONE,
    REPEAT_POSSIBLE,
    REPEAT_CERTAIN
};

static int repeat_state_of(port_history *history, const model_fragment *fragment)
{
    int all = history->known_valid && history->known_id == fragment->id;
    int any = all;
    int k;

    if (history->run != fragment->run) {
        history->run = fragment->run;
        history->known_valid = 0;
        history->possible.count = 0;
        return REPEAT_NONE;
    }
    for (k = 0; k < history->possible.count; k++) {
        if (evb_model.fragments[history->possible.items[k]].id == fragment->id) {
            any = 1;
        } else {
            all = 0;
        }
    }
    return all ? REPEAT_CERTAIN : any ? REPEAT_POSSIBLE : REPEAT_NONE;
}

static void history_update(port_history *history, int fragment_index)
{
    const model_fragment *fragment = &evb_model.fragments[fragment_index];
    int accepted = fragment->disposition & (DISP_ACCEPTED | DISP_LATE_CLOSE);

    if (!accepted) {
        return;
    }
    if (!(fragment->disposition & ~(DISP_ACCEPTED | DISP_LATE_CLOSE))) {
        history->known_valid = 1;
        history->known_id = fragment->id;
        history->possible.count = 0;
    } else {
        int_list_push(&history->possible, fragment_index);
    }
}

/* Decide the outcome of one fragment that passed the framing checks */
static void settle_fragment(model_fragment *fragment, int fragment_index, int repeat)
{
    if (repeat == REPEAT_CERTAIN && fragment->fate != FATE_OPEN) {
        model_mismatch("port %d event %u (cycle %lld): the fragment repeats the ID of the port's "
                       "previous accepted fragment, so it must be dropped, but it was %s",
                       fragment->port, fragment->id, fragment->first_cycle,
                       fragment->fate == FATE_ORPHAN           ? "reported as an orphan"
                       : fragment->fate == FATE_OUT_OF_WINDOW ? "reported out of window"
                                                               : "accepted");
    }
    if (fragment->orphan_required && fragment->fate != FATE_ORPHAN) {
        model_mismatch("port %d event %u: a later fragment was sent, so this one must be an "
                       "orphan, but it has no record",
                       fragment->port, fragment->id);
    }
    if (fragment->fate == FATE_SENT || fragment->fate == FATE_DISCARDED) {
        fragment->disposition = DISP_ACCEPTED;
    } else if (fragment->fate == FATE_ORPHAN) {
        fragment->disposition = DISP_ORPHAN;
    } else if (fragment->fate == FATE_OUT_OF_WINDOW) {
        fragment->disposition = DISP_OUT_OF_WINDOW;
    } else if (repeat == REPEAT_CERTAIN) {
        fragment->disposition = DISP_REPEAT;
    } else {
        fragment->disposition = classify_unaccounted(fragment, fragment_index);
        if (repeat == REPEAT_POSSIBLE) {
            fragment->disposition |= DISP_REPEAT;
        } else if (!fragment->disposition) {
            report_unexplained(fragment);
            fragment->disposition = DISP_ANY;
        }
    }
    free(fragment->payload);
    fragment->payload = NULL;
}

/* Latest cycle in which an event opened by an accept can have opened: before
 * any of its fragments was answered, and a deadline before its close */
static long long accept_open_hi(const model_event *event)
{
    long long latest = NEVER_CYCLE;
    int port;

    for (port = 0; port < MAX_PORTS; port++) {
        int k;

        for (k = 0; k < event->candidates[port].count; k++) {
            const model_fragment *fragment =
                &evb_model.fragments[event->candidates[port].items[k]];
            long long answered = fragment_judged_hi(fragment);

            if ((fragment->fate == FATE_SENT || fragment->fate == FATE_DISCARDED) &&
                answered < latest) {
                latest = answered;
            }
        }
    }
    if (event->sent && event->partial && event->sent_first - (long long)event->timeout < latest) {
        latest = event->sent_first - (long long)event->timeout;
    }
    if (event->record_type && event->record_cycle >= 0 &&
        event->record_cycle - (long long)event->timeout < latest) {
        latest = event->record_cycle - (long long)event->timeout;
    }
    return latest;
}

/* An orphan of an accepted event is allowed only while the accept may not
 * yet have opened the event, because it waited for admission or behind an
 * accept that did */
static void check_orphans(const model_event *event)
{
    long long latest;
    int port;

    if (event->data_driven || !event->has_accept) {
        return;
    }
    latest = accept_open_hi(event);
    for (port = 0; port < MAX_PORTS; port++) {
        int k;

        for (k = 0; k < event->candidates[port].count; k++) {
            const model_fragment *fragment =
                &evb_model.fragments[event->candidates[port].items[k]];

            if (fragment->fate == FATE_ORPHAN && fragment_lookup_lo(fragment) >= latest) {
                model_mismatch("port %d event %u: orphan record, but the event opened by cycle "
                               "%lld, before the header's word 2 at cycle %lld",
                               port, event->id, latest, fragment_lookup_lo(fragment));
            }
        }
    }
}

/* A data-driven header of an event that is open is answered once the newest
 * ID is set, or at the latest after ORPHAN_WAIT, and then joins without a
 * retry, so its port cannot stay held until the timeout. A header of another
 * class field may have been refused for its own class's space, and is left
 * out. */
static void check_held_header(const model_event *event, const model_fragment *fragment)
{
    long long answer;
    long long joined = NEVER_CYCLE;
    int cls = event->sent ? event->cls : event->record_cls;
    int port;

    if (!event->data_driven || !fragment->data_driven || fragment->word2_cycle < 0 ||
        !fragment->class_expects_port || fragment->cls != cls) {
        return;
    }
    answer = fragment->word2_cycle + OPEN_LATENCY + (long long)fragment->orphan_wait +
             LOOKUP_LATENCY;

    /* The event was open once another fragment had joined it */
    for (port = 0; port < MAX_PORTS; port++) {
        int k;

        for (k = 0; k < event->candidates[port].count; k++) {
            const model_fragment *member =
                &evb_model.fragments[event->candidates[port].items[k]];

            if ((member->fate == FATE_SENT || member->fate == FATE_DISCARDED) &&
                fragment_judged_hi(member) < joined) {
                joined = fragment_judged_hi(member);
            }
        }
    }
    if (joined > answer || event->close_lo <= answer + HELD_SLACK) {
        return;
    }
    if (port_held(fragment->port, answer + 2, answer + HELD_SLACK)) {
        model_mismatch("event %u: port %d held its header from cycle %lld past cycle %lld while "
                       "the event was open, and the event timed out without it",
                       event->id, fragment->port, fragment->word2_cycle, answer + HELD_SLACK);
    }
}

/* A fragment that ended well before a timed-out event closed belongs in it */
static void check_inclusion(model_event *event)
{
    uint32_t missing = event->expected_at_open & ~event->received;
    int port;

    for (port = 0; port < MAX_PORTS; port++) {
        int_list *list = &event->candidates[port];
        int k;

        if (!((missing >> port) & 1)) {
            continue;
        }
        for (k = 0; k < list->count; k++) {
            model_fragment *fragment = &evb_model.fragments[list->items[k]];

            if (fragment->fate != FATE_OPEN) {
                continue;
            }
            if (!event->data_driven &&
                fragment->first_cycle <= event->accept_cycle + CLOSE_MARGIN) {
                continue;
            }
            if (fragment->last_cycle + CLOSE_MARGIN < event->close_lo) {
                model_mismatch("event %u timed out no earlier than cycle %lld, but the fragment "
                               "of port %d ended at cycle %lld and is missing",
                               event->id, event->close_lo, port, fragment->last_cycle);
            } else {
                check_held_header(event, fragment);
            }
            break;
        }
    }
}

static void finish_event(model_event *event)
{
    int outcome = has_outcome(event);
    int any = event->has_accept;
    int port;

    for (port = 0; port < MAX_PORTS; port++) {
        if (event->candidates[port].count) {
            any = 1;
        }
    }
    if (event->identity_pending) {
        if (any) {
            model_check_identity((int)(event - evb_model.events), event->cls, event->bcid,
                                 "event");
        } else {
            model_mismatch("event %u was reported, but no accept or fragment carried its ID",
                           event->id);
        }
    }

    if (event->sent && event->partial && event->record_type != 2) {
        model_mismatch("partial event %u has no timeout record", event->id);
    }
    if (event->sent && !event->partial && event->truncated_any &&
        !event->truncation_record) {
        model_mismatch("event %u was truncated by its declared length but has no truncation "
                       "record",
                       event->id);
    }
    if (event->copies && !event->sent) {
        model_mismatch("event %u was copied, but its primary was never sent", event->id);
    }
    if (event->record_type == 2 && !event->sent) {
        model_mismatch("event %u was reported forwarded but never sent", event->id);
    }
    if (event->truncation_record && !event->sent) {
        model_mismatch("event %u has a truncation record but was never sent", event->id);
    }
    if (!outcome && event->has_accept && !event->data_driven && event->lossless) {
        model_mismatch("lossless event %u, accepted at cycle %lld, was neither sent nor discarded",
                       event->id, event->accept_cycle);
    }

    /* Timed-out events close no earlier than their deadline */
    if ((event->sent && event->partial) || event->record_type == 1) {
        long long open = event_open_lo(event);

        if (open != NEVER_CYCLE) {
            event->close_lo = open + (long long)event->timeout;
        }
        check_inclusion(event);
    }
    check_orphans(event);
    event->finished = 1;
}

/* Cells a broken link leaves allocated until the drain. A link met by no
 * read of the event can still be met by the freeing after a copy. */
static void settle_leaks(void)
{
    count_range leaked = {0, 0};
    int index;

    for (index = 0; index < evb_model.fragment_count; index++) {
        const model_fragment *fragment = &evb_model.fragments[index];
        const model_event *event;
        long long cells;
        long long sent;
        long long cell;
        long long cut = 0;

        if (fragment->fault_kind != FAULT_LINK || fragment->fate != FATE_SENT ||
            fragment->fault_stat_epoch != evb_model.stat_epoch) {
            continue;
        }
        event = &evb_model.events[fragment->event];
        cells = (fragment->stored + CELL_WORDS - 1) / CELL_WORDS;
        for (cell = (long long)fragment->fault_position + FRAGMENT_CHAINS; cell < cells;
             cell += FRAGMENT_CHAINS) {
            cut++;
        }
        if (!fragment->fault_reads) {
            if (event->copies) {
                leaked.hi += cut;
                evb_model.irq_memory_maybe |= IRQ_ECC_UNCORRECTABLE;
            }
            continue;
        }
        sent = (fragment->sent_stored + CELL_WORDS - 1) / CELL_WORDS;
        if (sent > (long long)fragment->fault_position + FRAGMENT_CHAINS) {
            sent = (long long)fragment->fault_position + FRAGMENT_CHAINS;
        }
        leaked.lo += cut;
        leaked.hi += cells - sent;
    }

    /* The freeing after a release stops at a lost link of the frozen event */
    for (index = 0; index < evb_model.held_fault_count; index++) {
        const held_fault *fault = &evb_model.held_faults[index];
        long long cut = 0;
        uint32_t cell;

        if (fault->kind != FAULT_LINK || fault->stat_epoch != evb_model.stat_epoch ||
            held_cell_cut(fault, fault->position)) {
            continue;
        }
        for (cell = fault->position + FRAGMENT_CHAINS; cell < fault->cells;
             cell += FRAGMENT_CHAINS) {
            cut++;
        }
        leaked.hi += cut;
        if (fault->released && !fault->freeing_open) {
            leaked.lo += cut;
        }
    }
    if (leaked.lo > evb_model.leaked.lo) {
        evb_model.irq_memory |= IRQ_LEAK;
    }
    evb_model.leaked = leaked;
}

/* The copy had not finished when its primary started, so the freeing after
 * both reads the links once more. The model sees the primary start only at
 * its first offered beat, so an earlier copy leaves it open. */
static int event_kept_for_copy(const model_event *event)
{
    return event->copy_read > event->primary_read || event->copy_last >= event->sent_first;
}

/* ECC counts of the faults in a frozen event after its send: the spy's reads
 * that met them, and the freeing after the release, which reads each link
 * word once up to a lost link and no data */
static void settle_held_faults(count_range *corrected, count_range *uncorrectable)
{
    int index;

    for (index = 0; index < evb_model.held_fault_count; index++) {
        held_fault *fault = &evb_model.held_faults[index];
        int is_corrected = fault->kind == FAULT_CORRECTED || fault->kind == FAULT_LINK_CORRECTED;
        count_range *range = is_corrected ? corrected : uncorrectable;
        uint32_t cause = is_corrected ? IRQ_ECC_CORRECTED : IRQ_ECC_UNCORRECTABLE;
        long long freeing_lo = 0;
        long long hi = fault->reads_hi;

        if (fault->stat_epoch != evb_model.stat_epoch) {
            continue;
        }
        if (FAULT_IN_LINK(fault->kind) && fault->position + FRAGMENT_CHAINS < fault->cells &&
            !held_cell_cut(fault, fault->position)) {
            hi++;
            if (fault->released && !fault->freeing_open) {
                freeing_lo = 1;
            }
        }
        range->lo += fault->reads_lo + freeing_lo;
        range->hi += hi;

        /* Raise the cause once, after the release */
        if (!fault->released) {
            if (hi) {
                evb_model.irq_memory_maybe |= cause;
            }
            continue;
        }
        if (fault->settled) {
            continue;
        }
        if ((fault->reads_lo && !fault->irq_cleared) ||
            (freeing_lo && !fault->irq_cleared_released)) {
            evb_model.irq_memory |= cause;
        } else if (hi) {
            evb_model.irq_memory_maybe |= cause;
        }
        fault->settled = 1;
    }
}

/* ECC counts of the reads after the first and of the freeing after a copy */
static void settle_memory_reads(void)
{
    count_range corrected = {0, 0};
    count_range uncorrectable = {0, 0};
    int index;

    for (index = 0; index < evb_model.fragment_count; index++) {
        const model_fragment *fragment = &evb_model.fragments[index];
        const model_event *event;
        count_range *range;
        long long extra;

        if (fragment->fault_kind == FAULT_NONE || fragment->event < 0 ||
            fragment->fault_stat_epoch != evb_model.stat_epoch) {
            continue;
        }
        event = &evb_model.events[fragment->event];
        if (!event->contents_fixed || event->members[fragment->port] != index) {
            continue;
        }
        range = fragment->fault_kind == FAULT_CORRECTED ||
                        fragment->fault_kind == FAULT_LINK_CORRECTED
                    ? &corrected
                    : &uncorrectable;

        /* The fault call counted the first read of a fault reported before any send */
        extra = fragment->fault_reads - (fragment->fault_after == 0 ? 1 : 0);
        if (extra > 0) {
            range->lo += extra;
            range->hi += extra;
        }
        if (FAULT_IN_LINK(fragment->fault_kind) && event->copies && event->sent) {
            if (fragment->fault_after < 2 && event_kept_for_copy(event)) {
                range->lo++;
            } else if (!fragment->fault_reads) {
                evb_model.irq_memory_maybe |= range == &corrected ? IRQ_ECC_CORRECTED
                                                                  : IRQ_ECC_UNCORRECTABLE;
            }
            range->hi++;
        }
    }
    settle_held_faults(&corrected, &uncorrectable);
    evb_model.ecc_extra_corrected = corrected;
    evb_model.ecc_extra_uncorrectable = uncorrectable;
}

/* Chosen events against the copies and monitored primaries seen */
static void check_choices(void)
{
    int cls;

    for (cls = 0; cls < NUM_CLASSES; cls++) {
        if (evb_model.run_copies[cls] + evb_model.run_monitored[cls] > evb_model.run_chosen[cls]) {
            model_mismatch("class %d: %lld copies and %lld monitored events, but only %lld "
                           "events chosen",
                           cls, evb_model.run_copies[cls], evb_model.run_monitored[cls],
                           evb_model.run_chosen[cls]);
        }
    }
}

int evb_model_finish(void)
{
    long long before = evb_model.mismatches;
    int index;

    printf("evb_model: finish after %d fragments, %d events, %d error records\n",
           evb_model.fragment_count, evb_model.event_count, evb_model.record_count);
    model_mark_lookups();

    /* Records that matched nothing when they arrived */
    for (index = 0; index < evb_model.record_count; index++) {
        model_record *record = &evb_model.records[index];

        if (!record->matched && !model_match_record(index)) {
            model_mismatch("error record 0x%08X 0x%08X 0x%08X matches no accept or fragment",
                           record->words[0], record->words[1], record->words[2]);
            record->matched = 1;
        }
    }
    for (index = 0; index < evb_model.rejection_count; index++) {
        expected_rejection *rejection = &evb_model.rejections[index];

        if (!rejection->matched) {
            model_mismatch("no rejection record for accept of event %u class %d", rejection->id,
                           rejection->cls);
            rejection->matched = 1;
        }
    }

    model_check_window();
    for (index = 0; index < evb_model.event_count; index++) {
        if (!evb_model.events[index].finished) {
            finish_event(&evb_model.events[index]);
        }
    }

    /* Every fragment ends in exactly one outcome, decided in arrival order per port */
    sort_outcomes();
    {
        port_history history[MAX_PORTS];
        int port;

        memset(history, 0, sizeof history);
        for (port = 0; port < MAX_PORTS; port++) {
            history[port].run = -1;
        }
        for (index = 0; index < evb_model.fragment_count; index++) {
            model_fragment *fragment = &evb_model.fragments[index];
            port_history *port_state = &history[fragment->port];
            int repeat;

            if (fragment->kind != KIND_CANDIDATE) {
                continue;
            }
            repeat = repeat_state_of(port_state, fragment);
            if (!fragment->disposition) {
                settle_fragment(fragment, index, repeat);
            }
            history_update(port_state, index);
        }
        for (port = 0; port < MAX_PORTS; port++) {
            free(history[port].possible.items);
        }
    }
    free_outcomes();

    model_settle_out_of_order();

    /* The block drained, so the freeze has ended and its cells were freed */
    for (index = 0; index < evb_model.held_fault_count; index++) {
        evb_model.held_faults[index].released = 1;
    }
    settle_leaks();
    settle_memory_reads();
    check_choices();

    /* A drained block holds no frozen event and has freed its cells */
    evb_model.spy_frozen = 0;
    evb_model.spy_held = 0;
    evb_model.settled = 1;
    model_compute_stats();
    evb_model.finished_stats = evb_model.stats;
    printf("evb_model: finish found %lld mismatches, %lld in all\n",
           evb_model.mismatches - before, evb_model.mismatches);
    return (int)evb_model.mismatches;
}

/* Statistics */

static int fragment_flagged(const model_fragment *fragment, const model_event *event)
{
    if (fragment->crc_error || fragment->length_error || fragment->bcid_range) {
        return EFFECT_ALWAYS;
    }
    if (!event || !has_outcome(event)) {
        return EFFECT_MAYBE;
    }
    return fragment->bcid != event->bcid ? EFFECT_ALWAYS : EFFECT_NONE;
}

static void disposition_effect(int disposition, const model_fragment *fragment,
                               int effect[FRAGMENT_COUNTERS])
{
    const model_event *event = fragment->event >= 0 ? &evb_model.events[fragment->event] : NULL;

    memset(effect, 0, FRAGMENT_COUNTERS * sizeof(int));
    switch (disposition) {
    case DISP_FRAMING:
        effect[COUNT_FRAMING] = EFFECT_ALWAYS;
        break;
    case DISP_DISABLED:
        effect[COUNT_DROPPED] = EFFECT_ALWAYS;
        break;
    case DISP_REPEAT:
    case DISP_DUPLICATE:
        effect[COUNT_DROPPED] = EFFECT_ALWAYS;
        effect[COUNT_DUPLICATE] = EFFECT_ALWAYS;
        break;
    case DISP_ACCEPTED:
        effect[COUNT_ACCEPTED] = EFFECT_ALWAYS;
        effect[COUNT_FLAGGED] = fragment_flagged(fragment, event);
        effect[COUNT_TRUNCATED] = fragment->truncated ? EFFECT_ALWAYS : EFFECT_NONE;
        break;
    case DISP_ORPHAN:
        effect[COUNT_DROPPED] = EFFECT_ALWAYS;
        effect[COUNT_ORPHAN] = EFFECT_ALWAYS;
        break;
    case DISP_LATE_LOOKUP:
        effect[COUNT_DROPPED] = EFFECT_ALWAYS;
        effect[COUNT_LATE] = EFFECT_ALWAYS;
        break;
    case DISP_LATE_CLOSE:
        effect[COUNT_ACCEPTED] = EFFECT_ALWAYS;
        effect[COUNT_LATE] = EFFECT_ALWAYS;
        effect[COUNT_FLAGGED] = fragment_flagged(fragment, event) ? EFFECT_MAYBE : EFFECT_NONE;
        effect[COUNT_TRUNCATED] = fragment->truncated ? EFFECT_MAYBE : EFFECT_NONE;
        break;
    case DISP_REFUSED:
        effect[COUNT_DROPPED] = EFFECT_ALWAYS;
        effect[COUNT_LATE] = EFFECT_MAYBE;
        break;
    case DISP_UNEXPECTED:
        effect[COUNT_DROPPED] = EFFECT_ALWAYS;
        break;
    case DISP_OUT_OF_WINDOW:
        effect[COUNT_DROPPED] = EFFECT_ALWAYS;
        effect[COUNT_OUT_OF_WINDOW] = EFFECT_ALWAYS;
        break;
    default:
        break;
    }
}

static void add_range(count_range *range, int always, int maybe)
{
    if (always) {
        range->lo++;
    }
    if (maybe) {
        range->hi++;
    }
}

static void add_exact(count_range *range, long long count)
{
    range->lo += count;
    range->hi += count;
}

/* Classes whose counters a disposition may touch. A duplicate or a fragment
 * late at the close may count under its own class or its event's, and a
 * header late at lookup under the classes that made it late. */
static int disposition_classes(int bit, const model_fragment *fragment)
{
    int own = 1 << fragment->cls;
    int event_classes = 0;

    if (fragment->event >= 0) {
        event_classes = event_class_mask(&evb_model.events[fragment->event]);
    }
    switch (bit) {
    case DISP_DUPLICATE:
    case DISP_LATE_CLOSE:
        return own | event_classes;
    case DISP_LATE_LOOKUP:
        return fragment->late_classes ? fragment->late_classes : own | event_classes;
    case DISP_REFUSED:
        return own | event_classes | fragment->late_classes;
    default:
        return own;
    }
}

static void add_fragment(stat_table *table, const model_fragment *fragment)
{
    static const int class_counters[3][2] = {
        {COUNT_LATE, CLASS_LATE}, {COUNT_ORPHAN, CLASS_ORPHAN}, {COUNT_DUPLICATE, CLASS_DUPLICATE}};
    int disposition = fragment->disposition ? fragment->disposition : DISP_ANY;
    int always[FRAGMENT_COUNTERS];
    int maybe[FRAGMENT_COUNTERS];
    int class_always[3][NUM_CLASSES];
    int class_maybe[3][NUM_CLASSES];
    int counter;
    int bit;
    int cls = fragment->cls;
    int port = fragment->port;
    int k;

    for (counter = 0; counter < FRAGMENT_COUNTERS; counter++) {
        always[counter] = 1;
        maybe[counter] = 0;
    }
    for (k = 0; k < 3; k++) {
        for (cls = 0; cls < NUM_CLASSES; cls++) {
            class_always[k][cls] = 1;
            class_maybe[k][cls] = 0;
        }
    }
    cls = fragment->cls;
    for (bit = 1; bit <= DISP_OUT_OF_WINDOW; bit <<= 1) {
        int effect[FRAGMENT_COUNTERS];
        int classes;
        int other;

        if (!(disposition & bit)) {
            continue;
        }
        disposition_effect(bit, fragment, effect);
        for (counter = 0; counter < FRAGMENT_COUNTERS; counter++) {
            if (effect[counter] != EFFECT_ALWAYS) {
                always[counter] = 0;
            }
            if (effect[counter] != EFFECT_NONE) {
                maybe[counter] = 1;
            }
        }

        /* A class counts for certain only if every outcome counts there alone */
        classes = disposition_classes(bit, fragment);
        for (k = 0; k < 3; k++) {
            int effect_here = effect[class_counters[k][0]];

            for (other = 0; other < NUM_CLASSES; other++) {
                if (effect_here != EFFECT_ALWAYS || classes != 1 << other) {
                    class_always[k][other] = 0;
                }
                if (effect_here != EFFECT_NONE && ((classes >> other) & 1)) {
                    class_maybe[k][other] = 1;
                }
            }
        }
    }

    /* A fragment with a bad header has no class */
    if (fragment->kind == KIND_FRAMING || fragment->kind == KIND_DISABLED) {
        cls = -1;
    }
    table->port_total[port]++;
    add_range(&table->port[port][0], always[COUNT_ACCEPTED], maybe[COUNT_ACCEPTED]);
    add_range(&table->port[port][1], always[COUNT_DROPPED], maybe[COUNT_DROPPED]);
    add_range(&table->port[port][2], always[COUNT_FLAGGED], maybe[COUNT_FLAGGED]);
    add_range(&table->port[port][3], always[COUNT_FRAMING], maybe[COUNT_FRAMING]);
    add_range(&table->global[GLOBAL_TRUNCATED], always[COUNT_TRUNCATED], maybe[COUNT_TRUNCATED]);
    add_range(&table->global[GLOBAL_OUT_OF_WINDOW], always[COUNT_OUT_OF_WINDOW],
              maybe[COUNT_OUT_OF_WINDOW]);
    if (cls < 0) {
        return;
    }
    for (k = 0; k < 3; k++) {
        int other;

        for (other = 0; other < NUM_CLASSES; other++) {
            add_range(&table->cls[other][class_counters[k][1]], class_always[k][other],
                      class_maybe[k][other]);
        }
    }
}

static void add_event(stat_table *table, const model_event *event)
{
    int epoch = evb_model.stat_epoch;

    if (event->sent && event->sent_stat_epoch == epoch) {
        add_exact(&table->cls[event->cls][CLASS_OPENED], 1);
        add_exact(&table->cls[event->cls][CLASS_SENT], 1);
    }
    if (event->record_type && event->record_stat_epoch == epoch) {
        add_exact(&table->cls[event->record_cls][CLASS_TIMED_OUT], 1);
        if (event->record_type == 1) {
            add_exact(&table->cls[event->record_cls][CLASS_OPENED], 1);
        }
    }
    if (has_outcome(event) || !event->finished) {
        return;
    }

    /* Refused lossy events */
    if (!event->data_driven && event->has_accept) {
        if (!event->lossless && event->accept_stat_epoch == epoch) {
            add_exact(&table->cls[event->accept_cls][CLASS_REFUSED], 1);
        }
    } else {
        int port;

        for (port = 0; port < MAX_PORTS; port++) {
            int k;

            for (k = 0; k < event->candidates[port].count; k++) {
                const model_fragment *fragment =
                    &evb_model.fragments[event->candidates[port].items[k]];

                if ((fragment->disposition & DISP_REFUSED) && fragment->stat_epoch == epoch) {
                    add_range(&table->cls[fragment->cls][CLASS_REFUSED], 0, 1);
                    port = MAX_PORTS;
                    break;
                }
            }
        }
    }
}

void model_compute_stats(void)
{
    stat_table *table = &evb_model.stats;
    int index;
    int cls;

    memset(table, 0, sizeof *table);
    for (index = 0; index < evb_model.fragment_count; index++) {
        if (evb_model.fragments[index].stat_epoch == evb_model.stat_epoch) {
            add_fragment(table, &evb_model.fragments[index]);
        }
    }
    for (index = 0; index < evb_model.event_count; index++) {
        add_event(table, &evb_model.events[index]);
    }
    for (cls = 0; cls < NUM_CLASSES; cls++) {
        add_exact(&table->cls[cls][CLASS_REJECTED], evb_model.accepts_rejected[cls]);
    }
    add_exact(&table->global[GLOBAL_CFG_REJECTS], evb_model.cfg_rejects);
    add_exact(&table->global[GLOBAL_ACCEPTS_RECEIVED], evb_model.accepts_received);
    add_exact(&table->global[GLOBAL_ECC_CORRECTED], evb_model.ecc_corrected);
    add_exact(&table->global[GLOBAL_ECC_UNCORRECTABLE], evb_model.ecc_uncorrectable);
    table->global[GLOBAL_ECC_CORRECTED].lo += evb_model.ecc_extra_corrected.lo;
    table->global[GLOBAL_ECC_CORRECTED].hi += evb_model.ecc_extra_corrected.hi;
    table->global[GLOBAL_ECC_UNCORRECTABLE].lo += evb_model.ecc_extra_uncorrectable.lo;
    table->global[GLOBAL_ECC_UNCORRECTABLE].hi += evb_model.ecc_extra_uncorrectable.hi;

    /* The spy's reads of a faulted event, and their number, depend on the test */
    if (evb_model.spy_ecc_open) {
        table->global[GLOBAL_ECC_CORRECTED].hi = NEVER_CYCLE;
        table->global[GLOBAL_ECC_UNCORRECTABLE].hi = NEVER_CYCLE;
    }
    if (evb_model.spy_misses_possible) {
        table->global[GLOBAL_SPY_MISSES].hi = NEVER_CYCLE;
    }
    for (cls = 0; cls < NUM_CLASSES; cls++) {
        long long skips = evb_model.stat_chosen[cls] - evb_model.stat_copies[cls] -
                          evb_model.stat_monitored[cls];

        if (skips < 0) {
            skips = 0;
        }
        table->skips_total[cls] = skips;
        add_exact(&table->monitor[cls][0], evb_model.stat_copies[cls]);
        table->monitor[cls][1].hi = skips;
        table->monitor[cls][2].hi = skips;

        /* A statistics clear under traffic can fall between a choice and its copy */
        if (evb_model.monitor_stats_inexact) {
            table->monitor[cls][0].lo = 0;
            table->monitor[cls][1].hi = evb_model.stat_chosen[cls];
            table->monitor[cls][2].hi = evb_model.stat_chosen[cls];
        }
    }
    table->global[GLOBAL_LEAKED_CELLS] = evb_model.leaked;
    if (evb_model.out_of_order_epoch == evb_model.stat_epoch) {
        table->global[GLOBAL_OUT_OF_ORDER_OPENS] = evb_model.out_of_order_opens;
        table->global[GLOBAL_OUT_OF_ORDER_FULL] = evb_model.out_of_order_full;
    }
    for (index = 0; index < STAT_BUSY_COUNTERS; index++) {
        table->busy[index].lo = 0;
        table->busy[index].hi = NEVER_CYCLE;
    }
    memset(evb_model.observed_valid, 0, sizeof evb_model.observed_valid);
    memset(evb_model.observed_skips_valid, 0, sizeof evb_model.observed_skips_valid);
    evb_model.stats_dirty = 0;
}
