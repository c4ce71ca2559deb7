/* Out-of-order opens and the header ID window */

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
        if (first_filed(event, port) >= 0) {
            return evb_model.fragments[first_filed(event, port)].cls;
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

            if (fragment->fate == FATE_OUT_OF_WINDOW) {
                continue;
            }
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

            if (fragment->fate == FATE_OUT_OF_WINDOW || (!member && entry->admitted)) {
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

/* Header ID window */

/* An accept of trigger-driven mode or a judged data-driven header, which
 * moves the newest ID at some cycle from lo to hi */
typedef struct {
    int run;
    long long seq;
    long long lo;
    long long hi;
    int fragment;
} id_mover;

/* A data-driven header and the newest IDs it can have been judged against */
typedef struct {
    long long lo;
    long long hi;
    int newest_set;
    long long newest_lo;
    int any_set;
    long long newest_hi;
    int possibly_beyond;
    int certainly_beyond;
    int possibly_far;
    int certainly_far;
    int maybe_waiting;
} window_view;

/* Movers sorted by start and by end, with running maxima of their IDs */
typedef struct {
    const id_mover *movers;
    int count;
    int *by_lo;
    int *by_hi;
    long long *certain_max;
    int *best;
    int *second;
} mover_index;

static const id_mover *sort_movers;

static int compare_mover_lo(const void *a, const void *b)
{
    const id_mover *left = &sort_movers[*(const int *)a];
    const id_mover *right = &sort_movers[*(const int *)b];

    if (left->run != right->run) {
        return left->run < right->run ? -1 : 1;
    }
    return left->lo < right->lo ? -1 : left->lo > right->lo;
}

static int compare_mover_hi(const void *a, const void *b)
{
    const id_mover *left = &sort_movers[*(const int *)a];
    const id_mover *right = &sort_movers[*(const int *)b];

    if (left->run != right->run) {
        return left->run < right->run ? -1 : 1;
    }
    return left->hi < right->hi ? -1 : left->hi > right->hi;
}

static int window_header(const model_fragment *fragment)
{
    return fragment->kind == KIND_CANDIDATE && fragment->data_driven;
}

/* Cycles in which a data-driven header can have been judged. It waits while
 * its run has no newest ID. A header that is dropped out of window, or whose
 * port kept tready high, is answered within the open bound of its word 2. */
static void header_window(const model_fragment *fragment, long long *lo, long long *hi)
{
    long long first_set = model_run_first_set(fragment->run);

    *lo = fragment_lookup_lo(fragment);
    if (first_set != NEVER_CYCLE && first_set > *lo) {
        *lo = first_set;
    }
    *hi = fragment_judged_hi(fragment);
    if (fragment->word2_cycle >= 0 &&
        (fragment->fate == FATE_OUT_OF_WINDOW || !fragment->lookup_held) &&
        fragment->word2_cycle + OPEN_LATENCY < *hi) {
        *hi = fragment->word2_cycle + OPEN_LATENCY;
    }
    if (*hi < *lo) {
        *hi = *lo;
    }
}

/* Last mover in sorted order with its key at most limit within one run, -1 if none */
static int last_at_most(const mover_index *movers, const int *order, int run, long long limit,
                        int by_hi)
{
    int low = 0;
    int high = movers->count;

    while (low < high) {
        int middle = (low + high) / 2;
        const id_mover *mover = &movers->movers[order[middle]];
        long long key = by_hi ? mover->hi : mover->lo;

        if (mover->run < run || (mover->run == run && key <= limit)) {
            low = middle + 1;
        } else {
            high = middle;
        }
    }
    if (low == 0 || movers->movers[order[low - 1]].run != run) {
        return -1;
    }
    return low - 1;
}

/* Some newest ID the header can have met lies in from to below to */
static int possibly_in(const window_view *view, const mover_index *movers, int position,
                       const model_fragment *fragment, int fragment_index, long long from,
                       long long to)
{
    int k;

    if (view->newest_set && view->newest_lo >= to) {
        return 0;
    }
    if (!view->any_set || view->newest_hi < from) {
        return 0;
    }
    if (view->newest_set && view->newest_lo >= from) {
        return 1;
    }
    for (k = position; k >= 0 && movers->movers[movers->by_lo[k]].run == fragment->run; k--) {
        const id_mover *mover = &movers->movers[movers->by_lo[k]];

        if (mover->fragment != fragment_index && mover->seq >= from && mover->seq < to &&
            (!view->newest_set || mover->seq > view->newest_lo)) {
            return 1;
        }
    }
    return 0;
}

/* Every newest ID the header can have met lies in from to below to */
static int certainly_in(const window_view *view, long long from, long long to)
{
    return view->newest_set && view->newest_lo >= from && view->newest_hi < to;
}

/* Newest IDs that one header can have been judged against. A header is
 * beyond the window when it lies more than ID_WINDOW ahead, and far when it
 * lies more than 2^30 ahead, where no candidate helps it. */
static void fill_view(window_view *view, const model_fragment *fragment, int fragment_index,
                      const mover_index *movers)
{
    long long oldest = fragment->seq - ID_HALF + 1;
    long long far = fragment->seq - ID_QUARTER;
    long long near = fragment->seq - (long long)fragment->id_window;
    int position;

    memset(view, 0, sizeof *view);
    header_window(fragment, &view->lo, &view->hi);

    /* Certain movers that ended before the lookup */
    position = last_at_most(movers, movers->by_hi, fragment->run, view->lo - 1, 1);
    if (position >= 0 && movers->certain_max[position] != -NEVER_CYCLE) {
        view->newest_set = 1;
        view->newest_lo = movers->certain_max[position];
    }

    /* Any mover other than the header that may have come before its answer */
    position = last_at_most(movers, movers->by_lo, fragment->run, view->hi, 0);
    if (position >= 0) {
        int pick = movers->movers[movers->best[position]].fragment == fragment_index
                       ? movers->second[position]
                       : movers->best[position];

        if (pick >= 0) {
            view->any_set = 1;
            view->newest_hi = movers->movers[pick].seq;
        }
    }
    if (view->newest_set && (!view->any_set || view->newest_hi < view->newest_lo)) {
        view->any_set = 1;
        view->newest_hi = view->newest_lo;
    }
    view->maybe_waiting = !view->newest_set;

    view->possibly_beyond =
        possibly_in(view, movers, position, fragment, fragment_index, oldest, near);
    view->certainly_beyond = certainly_in(view, oldest, near);
    view->possibly_far = view->possibly_beyond &&
                         possibly_in(view, movers, position, fragment, fragment_index, oldest, far);
    view->certainly_far = certainly_in(view, oldest, far);
}

/* A header that left the candidate, out of window or waiting for agreement */
typedef struct {
    int fragment;
    int certain;
} window_candidate;

/* Whether the header may have confirmed a candidate, and whether it certainly
 * did. The candidate is the last header left before it, unless a confirm
 * cleared it or the newest ID reached it. */
static void judge_confirm(const model_fragment *header, int header_index,
                          const window_view *views, const int *view_of,
                          const window_candidate *candidates, int candidate_count,
                          const int *headers, int header_count, int *possible, int *certain)
{
    const window_view *view = &views[view_of[header_index]];
    long long latest_certain = -NEVER_CYCLE;
    long long earliest = NEVER_CYCLE;
    int any_certain = 0;
    int all_confirm = 1;
    int k;

    *possible = 0;
    *certain = 0;
    for (k = 0; k < candidate_count; k++) {
        const model_fragment *candidate = &evb_model.fragments[candidates[k].fragment];
        const window_view *seen = &views[view_of[candidates[k].fragment]];

        if (candidates[k].fragment == header_index || candidate->run != header->run ||
            seen->lo > view->hi) {
            continue;
        }
        if (view->newest_set && candidate->seq <= view->newest_lo) {
            continue;
        }
        if (window_confirms(candidate->seq, candidate->port, header)) {
            *possible = 1;
        }
        if (candidates[k].certain && seen->hi < view->lo) {
            any_certain = 1;
            if (seen->lo > latest_certain) {
                latest_certain = seen->lo;
            }
        }
    }
    if (!*possible || !any_certain) {
        return;
    }

    /* Every candidate that may be the last one before the header confirms */
    for (k = 0; k < candidate_count; k++) {
        const model_fragment *candidate = &evb_model.fragments[candidates[k].fragment];
        const window_view *seen = &views[view_of[candidates[k].fragment]];

        if (candidates[k].fragment == header_index || candidate->run != header->run ||
            seen->lo > view->hi || seen->hi < latest_certain) {
            continue;
        }
        if (!window_confirms(candidate->seq, candidate->port, header) ||
            (view->any_set && candidate->seq <= view->newest_hi)) {
            all_confirm = 0;
        }
        if (seen->lo < earliest) {
            earliest = seen->lo;
        }
    }
    if (!all_confirm) {
        return;
    }

    /* No other header may have confirmed and cleared the candidate in between */
    for (k = 0; k < header_count; k++) {
        const model_fragment *other = &evb_model.fragments[headers[k]];
        const window_view *seen = &views[k];

        if (headers[k] == header_index || other->fate == FATE_OUT_OF_WINDOW ||
            other->run != header->run || !(seen->possibly_beyond || seen->maybe_waiting)) {
            continue;
        }
        if (seen->lo <= view->hi && seen->hi >= earliest) {
            return;
        }
    }
    *certain = 1;
}

/* Check one header against the window, once */
static void check_header_window(model_fragment *fragment, const window_view *view, int possible,
                                int certain)
{
    if (fragment->fate == FATE_OUT_OF_WINDOW) {
        if (!view->possibly_far && !(view->possibly_beyond && !certain)) {
            model_mismatch("port %d event %u (cycle %lld): out-of-window record, but the header "
                           "was %s",
                           fragment->port, fragment->id, fragment->first_cycle,
                           view->possibly_beyond ? "confirming the jump candidate"
                           : view->any_set       ? "within ID_WINDOW of the newest ID"
                                                 : "waiting for agreement at the run start");
        }
        return;
    }
    if (fragment->out_of_window_required) {
        model_mismatch("port %d event %u: a later fragment of the port was sent, so this one "
                       "must be out of window, but it has no record",
                       fragment->port, fragment->id);
    }
    if (view->certainly_beyond && (view->certainly_far || !possible) &&
        fragment->class_expects_port) {
        model_mismatch("port %d event %u (cycle %lld): the header lies %s of the newest ID%s, "
                       "but has no out-of-window record",
                       fragment->port, fragment->id, fragment->first_cycle,
                       view->certainly_far ? "more than 2^30 ahead" : "beyond ID_WINDOW",
                       view->certainly_far ? "" : " and confirms no candidate");
    }
}

static void index_movers(mover_index *index)
{
    const id_mover *movers = index->movers;
    int count = index->count;
    int k;

    index->by_lo = (int *)calloc((size_t)count + 1, sizeof(int));
    index->by_hi = (int *)calloc((size_t)count + 1, sizeof(int));
    index->certain_max = (long long *)calloc((size_t)count + 1, sizeof(long long));
    index->best = (int *)calloc((size_t)count + 1, sizeof(int));
    index->second = (int *)calloc((size_t)count + 1, sizeof(int));
    for (k = 0; k < count; k++) {
        index->by_lo[k] = k;
        index->by_hi[k] = k;
    }
    sort_movers = movers;
    qsort(index->by_lo, (size_t)count, sizeof(int), compare_mover_lo);
    qsort(index->by_hi, (size_t)count, sizeof(int), compare_mover_hi);

    /* Newest mover by end, and the two newest movers by start */
    for (k = 0; k < count; k++) {
        const id_mover *mover = &movers[index->by_hi[k]];
        int fresh = k == 0 || movers[index->by_hi[k - 1]].run != mover->run;
        long long previous = fresh ? -NEVER_CYCLE : index->certain_max[k - 1];

        index->certain_max[k] = mover->seq > previous ? mover->seq : previous;
    }
    for (k = 0; k < count; k++) {
        int current = index->by_lo[k];
        int fresh = k == 0 || movers[index->by_lo[k - 1]].run != movers[current].run;
        int best = fresh ? -1 : index->best[k - 1];
        int second = fresh ? -1 : index->second[k - 1];

        if (best < 0 || movers[current].seq > movers[best].seq) {
            second = best;
            best = current;
        } else if (second < 0 || movers[current].seq > movers[second].seq) {
            second = current;
        }
        index->best[k] = best;
        index->second[k] = second;
    }
}

static void free_index(mover_index *index)
{
    free(index->by_lo);
    free(index->by_hi);
    free(index->certain_max);
    free(index->best);
    free(index->second);
}

/* Rebuild the IDs certain to have moved the newest ID, for the class clears */
static void rebuild_seen(const id_mover *movers, int count)
{
    int k;

    evb_model.seen_count = 0;
    for (k = 0; k < count; k++) {
        const id_mover *mover = &movers[k];
        seen_id *entry;

        if (mover->hi == NEVER_CYCLE) {
            continue;
        }
        evb_model.seen = (seen_id *)model_grow(evb_model.seen, &evb_model.seen_capacity,
                                               evb_model.seen_count + 1, sizeof(seen_id));
        entry = &evb_model.seen[evb_model.seen_count++];
        entry->run = mover->run;
        entry->seq = mover->seq;
        entry->cycle = mover->fragment < 0 ? mover->lo : mover->hi - LOOKUP_LATENCY;
    }
}

void model_check_window(void)
{
    id_mover *movers;
    mover_index index;
    window_view *views;
    window_candidate *candidates;
    int *headers;
    int *view_of;
    int count = 0;
    int header_count = 0;
    int candidate_count = 0;
    int k;

    movers = (id_mover *)calloc((size_t)(evb_model.accept_count + evb_model.fragment_count + 1),
                                sizeof(id_mover));
    headers = (int *)calloc((size_t)evb_model.fragment_count + 1, sizeof(int));
    view_of = (int *)calloc((size_t)evb_model.fragment_count + 1, sizeof(int));
    candidates = (window_candidate *)calloc((size_t)evb_model.fragment_count + 1,
                                            sizeof(window_candidate));

    /* Accepts of trigger-driven mode move the newest ID within the open bound */
    for (k = 0; k < evb_model.accept_count; k++) {
        id_mover *mover = &movers[count++];

        mover->run = evb_model.accepts[k].run;
        mover->seq = evb_model.accepts[k].seq;
        mover->lo = evb_model.accepts[k].cycle;
        mover->hi = evb_model.accepts[k].cycle + ACCEPT_LATENCY - 1;
        mover->fragment = -1;
    }

    /* A data-driven header without an out-of-window record was judged and
     * moved the newest ID, unless its port is not expected by its class. Such
     * a header can only have joined an event whose opener moved it already. */
    for (k = 0; k < evb_model.fragment_count; k++) {
        const model_fragment *fragment = &evb_model.fragments[k];
        id_mover *mover;

        if (!window_header(fragment)) {
            continue;
        }
        view_of[k] = header_count;
        headers[header_count++] = k;
        if (fragment->fate == FATE_OUT_OF_WINDOW || !fragment->class_expects_port) {
            continue;
        }
        mover = &movers[count++];
        mover->run = fragment->run;
        mover->seq = fragment->seq;
        header_window(fragment, &mover->lo, &mover->hi);
        mover->fragment = k;
    }
    rebuild_seen(movers, count);
    index.movers = movers;
    index.count = count;
    index_movers(&index);

    /* What each header can have met, and which headers can have left the
     * candidate: every out-of-window header, and possibly one that waited */
    views = (window_view *)calloc((size_t)header_count + 1, sizeof(window_view));
    for (k = 0; k < header_count; k++) {
        const model_fragment *fragment = &evb_model.fragments[headers[k]];

        fill_view(&views[k], fragment, headers[k], &index);
        if (fragment->fate == FATE_OUT_OF_WINDOW || views[k].maybe_waiting) {
            candidates[candidate_count].fragment = headers[k];
            candidates[candidate_count].certain = fragment->fate == FATE_OUT_OF_WINDOW;
            candidate_count++;
        }
    }

    for (k = 0; k < header_count; k++) {
        model_fragment *fragment = &evb_model.fragments[headers[k]];
        int possible;
        int certain;

        if (fragment->window_checked) {
            continue;
        }
        fragment->window_checked = 1;
        judge_confirm(fragment, headers[k], views, view_of, candidates, candidate_count, headers,
                      header_count, &possible, &certain);
        check_header_window(fragment, &views[k], possible, certain);
    }

    free(views);
    free_index(&index);
    free(candidates);
    free(view_of);
    free(headers);
    free(movers);
}
