/* Out-of-order opens and their places */

#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#define EVB_MODEL_NO_DPI
#include "evb_model.h"
#include "evb_model_internal.h"

/* A freed place reaches the lookup within this many cycles */
#define PLACE_RETURN 16

/* Refusals of a held header have no count the model can bound, so the counter
 * is allowed anything from its lower bound to half its range above it */
#define RETRY_SPAN 0x7FFFFFFFLL

/* Times around one data-driven event of an ID-ordered class */
typedef struct {
    int index;
    int cls;
    int admitted;
    int refused;
    long long lookup_lo;
    long long lookup_hi;
    long long first_lookup_lo;
    long long first_lookup_hi;
    long long hold_sure_lo;
    long long hold_sure_hi;
    long long hold_maybe_lo;
    long long hold_maybe_hi;
    int certain;
    int possible;
} order_entry;

static int has_outcome(const model_event *event)
{
    return event->sent || event->record_type == 1;
}

static long long min_cycle(long long a, long long b)
{
    return a < b ? a : b;
}

/* Window of the first lookup of one header, and the latest cycle of its open or
 * join: a header whose port did not stall was not answered retry */
static void fragment_lookup(const model_fragment *fragment, int may_retry, long long *lo,
                            long long *hi, long long *joined)
{
    *lo = fragment_lookup_lo(fragment);
    if (fragment->word2_cycle >= 0) {
        *hi = fragment->word2_cycle + LOOKUP_LATENCY;
    } else {
        *hi = may_retry ? NEVER_CYCLE : fragment->last_cycle + CLOSE_MARGIN;
    }
    *joined = may_retry && fragment->lookup_held ? NEVER_CYCLE : *hi;
}

/* Class of an event that may never have opened */
static int entry_class(const model_event *event)
{
    int port;

    if (event->sent) {
        return event->cls;
    }
    if (event->record_type) {
        return event->record_cls;
    }
    for (port = 0; port < MAX_PORTS; port++) {
        if (event->candidates[port].count) {
            return evb_model.fragments[event->candidates[port].items[0]].cls;
        }
    }
    return -1;
}

/* Some fragment of the event may have been dropped as refused, and for certain
 * when the first header looked up can only have been refused */
static int refused_event(const model_event *event, int *certain)
{
    const model_fragment *first = NULL;
    int any = 0;
    int port;

    for (port = 0; port < MAX_PORTS; port++) {
        int k;

        for (k = 0; k < event->candidates[port].count; k++) {
            const model_fragment *fragment =
                &evb_model.fragments[event->candidates[port].items[k]];

            if (fragment->disposition & DISP_REFUSED) {
                any = 1;
            }
            if (!first || fragment_lookup_lo(fragment) < fragment_lookup_lo(first)) {
                first = fragment;
            }
        }
    }
    *certain = first && first->disposition == DISP_REFUSED;
    return any;
}

/* Windows of the open, of the first lookup and of the hold of one event */
static void fill_entry(order_entry *entry, const model_event *event)
{
    long long open_hi = NEVER_CYCLE;
    long long first_lo = NEVER_CYCLE;
    long long first_hi = NEVER_CYCLE;
    int may_retry = event->lossless;
    int port;

    for (port = 0; port < MAX_PORTS; port++) {
        int k;

        for (k = 0; k < event->candidates[port].count; k++) {
            const model_fragment *fragment =
                &evb_model.fragments[event->candidates[port].items[k]];
            long long lo;
            long long hi;
            long long joined;
            int member = fragment->fate == FATE_SENT || fragment->fate == FATE_DISCARDED;

            if (!member && entry->admitted) {
                continue;
            }
            fragment_lookup(fragment, may_retry, &lo, &hi, &joined);
            if (lo < first_lo) {
                first_lo = lo;
                first_hi = hi;
            }
            if (member && joined < open_hi) {
                open_hi = joined;
            }
        }
    }
    if (event->sent) {
        open_hi = min_cycle(open_hi, event->sent_first);
    }
    if (event->record_type && event->record_cycle >= 0) {
        open_hi = min_cycle(open_hi, event->record_cycle);
    }
    entry->lookup_lo = event_open_lo(event);
    entry->lookup_hi = entry->admitted ? open_hi : first_hi;
    entry->first_lookup_lo = first_lo;
    entry->first_lookup_hi = first_hi;

    /* Held from the open until sent or discarded */
    entry->hold_sure_lo = entry->lookup_hi;
    entry->hold_sure_hi = -NEVER_CYCLE;
    entry->hold_maybe_lo = entry->lookup_lo;
    entry->hold_maybe_hi = NEVER_CYCLE;
    if (event->sent) {
        entry->hold_sure_hi = event->sent_first - CLOSE_MARGIN;
        entry->hold_maybe_hi = event->sent_first + PLACE_RETURN;
    } else if (event->record_type == 1 && event->record_cycle >= 0) {
        entry->hold_sure_hi = event->record_cycle;
    }
}

/* Whether another event holds a place throughout a window, or at some time in it */
static int holds_place(const order_entry *other, long long lo, long long hi, int sure)
{
    if (!other->admitted) {
        return 0;
    }
    if (sure) {
        return other->certain && other->hold_sure_lo < lo && other->hold_sure_hi > hi;
    }
    return other->possible && other->hold_maybe_lo <= hi && other->hold_maybe_hi >= lo;
}

/* Whether a class finds no place for an out-of-order open in a window, for
 * certain or possibly. A class takes a place only while the free places
 * outnumber the enabled lossless classes, other than itself, that hold none. */
static int no_place(const order_entry *entries, int count, int self, long long lo, long long hi,
                    int sure)
{
    int cls = entries[self].cls;
    int held = 0;
    int holding_sure[NUM_CLASSES] = {0};
    int holding_maybe[NUM_CLASSES] = {0};
    int waiting = 0;
    int k;

    for (k = 0; k < count; k++) {
        const order_entry *other = &entries[k];

        if (k == self) {
            continue;
        }
        if (holds_place(other, lo, hi, sure)) {
            held++;
        }
        if (other->cls >= 0 && holds_place(other, lo, hi, 1)) {
            holding_sure[other->cls] = 1;
        }
        if (other->cls >= 0 && holds_place(other, lo, hi, 0)) {
            holding_maybe[other->cls] = 1;
        }
    }

    /* Count the other lossless classes whose kept place stays free */
    for (k = 0; k < NUM_CLASSES; k++) {
        if (k == cls || !class_lossless(&evb_model.active, k) ||
            !class_expected(&evb_model.active, k)) {
            continue;
        }
        if (sure ? !holding_maybe[k] : !holding_sure[k]) {
            waiting++;
        }
    }
    return OUT_OF_ORDER_PLACES - held <= waiting;
}

/* Whether the class's newest opened ID was newer than the event when it was
 * looked up in a window. The newest opened ID follows the opens in time, so
 * the events that opened before the window for certain are folded in the
 * order of their opens, and each event that may have opened before is tried
 * as the newest. */
static void newer_open(const order_entry *entries, const int *by_open, int count, int self,
                       long long lo, long long hi, int *certain, int *possible)
{
    const model_event *event = &evb_model.events[entries[self].index];
    uint32_t newest = 0;
    int have = 0;
    int k;

    for (k = 0; k < count; k++) {
        const order_entry *other = &entries[by_open[k]];
        const model_event *opened = &evb_model.events[other->index];

        if (by_open[k] == self || !other->admitted || other->cls != entries[self].cls ||
            opened->run != event->run || other->lookup_hi >= lo) {
            continue;
        }
        if (!have || id_newer(opened->id, newest)) {
            newest = opened->id;
            have = 1;
        }
    }
    *certain = have && id_newer(newest, event->id);
    *possible = *certain;
    for (k = 0; k < count; k++) {
        const order_entry *other = &entries[by_open[k]];
        const model_event *opened = &evb_model.events[other->index];

        if (by_open[k] == self || !other->admitted || other->cls != entries[self].cls ||
            opened->run != event->run || other->lookup_hi < lo || other->lookup_lo > hi) {
            continue;
        }
        if (have && !id_newer(opened->id, newest)) {
            continue;
        }
        if (id_newer(opened->id, event->id)) {
            *possible = 1;
        } else {
            *certain = 0;
        }
    }
}

/* Sort order of the opens */
static const order_entry *sort_entries;

static int compare_open(const void *a, const void *b)
{
    long long left = sort_entries[*(const int *)a].lookup_lo;
    long long right = sort_entries[*(const int *)b].lookup_lo;

    return left < right ? -1 : left > right;
}

static int counts_now(const model_event *event)
{
    int epoch = evb_model.stat_epoch;

    if (event->sent) {
        return event->sent_stat_epoch == epoch;
    }
    if (event->record_type) {
        return event->record_stat_epoch == epoch;
    }
    return 1;
}

/* Mark the headers whose port stalled while they were looked up */
void model_mark_lookups(void)
{
    int index;

    for (index = 0; index < evb_model.fragment_count; index++) {
        model_fragment *fragment = &evb_model.fragments[index];

        if (fragment->word2_cycle >= 0) {
            fragment->lookup_held = port_stalled(fragment->port, fragment->word2_cycle,
                                                 fragment->word2_cycle + LOOKUP_LATENCY + 2);
        }
    }
}

void model_settle_out_of_order(void)
{
    order_entry *entries;
    int *by_open;
    int count = 0;
    int index;
    long long opens_lo = 0;
    long long opens_hi = 0;
    long long full_lo = 0;
    long long full_hi = 0;
    int retried = 0;

    entries = (order_entry *)calloc((size_t)(evb_model.event_count + 1), sizeof(order_entry));
    for (index = 0; index < evb_model.event_count; index++) {
        model_event *event = &evb_model.events[index];
        order_entry *entry = &entries[count];
        int certain_refusal;

        if (!event->data_driven || !event->id_ordered) {
            continue;
        }
        entry->index = index;
        entry->cls = entry_class(event);
        entry->admitted = has_outcome(event);
        entry->refused = !entry->admitted && !event->lossless &&
                         refused_event(event, &certain_refusal);
        if (!entry->admitted && !entry->refused && !event->lossless) {
            continue;
        }
        fill_entry(entry, event);
        count++;
    }

    /* Decide which opens were out of order */
    by_open = (int *)calloc((size_t)(count + 1), sizeof(int));
    for (index = 0; index < count; index++) {
        by_open[index] = index;
    }
    sort_entries = entries;
    qsort(by_open, (size_t)count, sizeof(int), compare_open);
    for (index = 0; index < count; index++) {
        order_entry *entry = &entries[index];

        if (entry->admitted) {
            newer_open(entries, by_open, count, index, entry->lookup_lo, entry->lookup_hi,
                       &entry->certain, &entry->possible);
        }
    }

    for (index = 0; index < count; index++) {
        order_entry *entry = &entries[index];
        model_event *event = &evb_model.events[entry->index];
        int certain;
        int possible;
        int certain_refusal = 0;

        event->open_lo = entry->lookup_lo;
        event->open_hi = entry->lookup_hi;
        event->out_of_order_certain = entry->certain;
        event->out_of_order_possible = entry->possible;

        /* An open never takes a ninth place */
        if (entry->admitted && entry->certain &&
            no_place(entries, count, index, entry->lookup_lo, entry->lookup_hi, 1)) {
            model_mismatch("event %u opened out of order between cycles %lld and %lld, while "
                           "no out-of-order place was free",
                           event->id, entry->lookup_lo, entry->lookup_hi);
        }
        if (!counts_now(event)) {
            continue;
        }
        if (entry->admitted) {
            opens_lo += entry->certain;
            opens_hi += entry->possible;
        }

        /* Refusals for a full set at the first lookup */
        newer_open(entries, by_open, count, index, entry->first_lookup_lo, entry->first_lookup_hi,
                   &certain, &possible);
        if (!possible ||
            !no_place(entries, count, index, entry->first_lookup_lo, entry->first_lookup_hi, 0)) {
            continue;
        }
        if (entry->refused) {
            refused_event(event, &certain_refusal);
            full_hi++;
        } else if (event->lossless) {
            /* A held header is refused again at every retry */
            retried = 1;
        }
        if (certain &&
            no_place(entries, count, index, entry->first_lookup_lo, entry->first_lookup_hi, 1)) {
            if (entry->refused && certain_refusal) {
                full_lo++;
            } else if (event->lossless) {
                full_lo++;
            } else if (entry->admitted) {
                model_mismatch("lossy event %u opened out of order between cycles %lld and %lld, "
                               "while no out-of-order place was free",
                               event->id, entry->first_lookup_lo, entry->first_lookup_hi);
            }
        }
    }
    free(by_open);
    free(entries);

    if (retried) {
        full_hi = full_lo + RETRY_SPAN;
    }
    evb_model.out_of_order_epoch = evb_model.stat_epoch;
    evb_model.out_of_order_opens.lo = opens_lo;
    evb_model.out_of_order_opens.hi = opens_hi;
    evb_model.out_of_order_full.lo = full_lo;
    evb_model.out_of_order_full.hi = full_hi;
}
