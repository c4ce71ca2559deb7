/* Emitted events and error records */

#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#define EVB_MODEL_NO_DPI
#include "evb_model.h"
#include "evb_model_internal.h"

#define EVENT_MARKER 0xEBE5u
#define FRAGMENT_MARKER 0xEBF4u
#define TRAILER_MARKER 0xEBEEu
#define FORMAT_VERSION 0x01u
#define FULL_KEEP 0xFFFFFFFFu

/* Fragment header flag bits, from bit 16 of word 2 */
#define FLAG_TRUNCATED 0x01u
#define FLAG_BCID_MISMATCH 0x02u
#define FLAG_BCID_RANGE 0x04u
#define FLAG_LENGTH_ERROR 0x08u
#define FLAG_CRC_ERROR 0x10u

/* Event status bits of trailer word 1 */
#define STATUS_DATA_ERROR 0x01u
#define STATUS_FRAGMENT_ERROR 0x02u
#define STATUS_BCID_MISMATCH 0x04u
#define STATUS_TRUNCATED 0x08u
#define STATUS_PARTIAL 0x10u

static uint32_t expected_flags(const model_fragment *fragment, uint32_t event_bcid)
{
    uint32_t flags = 0;

    if (fragment->truncated) {
        flags |= FLAG_TRUNCATED;
    }
    if (fragment->bcid != event_bcid) {
        flags |= FLAG_BCID_MISMATCH;
    }
    if (fragment->bcid_range) {
        flags |= FLAG_BCID_RANGE;
    }
    if (fragment->length_error) {
        flags |= FLAG_LENGTH_ERROR;
    }
    if (fragment->crc_error) {
        flags |= FLAG_CRC_ERROR;
    }
    return flags;
}

/* Class and BCID of an event against its accept or its first fragments */
int model_check_identity(int index, int cls, uint32_t bcid, const char *what)
{
    model_event *event = &evb_model.events[index];
    int any = 0;
    int port;

    if (event->has_accept) {
        if (cls != event->accept_cls || bcid != event->accept_bcid) {
            model_mismatch("%s %u: class %d BCID %u, the accept has class %d BCID %u", what,
                           event->id, cls, bcid, event->accept_cls, event->accept_bcid);
            return 1;
        }
        event->identity_pending = 0;
        return 0;
    }
    for (port = 0; port < MAX_PORTS; port++) {
        const model_fragment *first;

        if (first_filed(event, port) < 0) {
            continue;
        }
        any = 1;
        first = &evb_model.fragments[first_filed(event, port)];
        if (first->cls == cls && first->bcid == bcid) {
            event->identity_pending = 0;
            return 0;
        }
    }
    if (!any) {
        event->identity_pending = 1;
        event->cls = cls;
        event->bcid = bcid;
        return 0;
    }
    model_mismatch("%s %u: class %d BCID %u matches no first fragment of the event", what,
                   event->id, cls, bcid);
    return 1;
}

static void check_destination(const model_event *event, int cls, int dest)
{
    uint32_t enabled = config_dest_enable(&evb_model.active);
    int policy = class_policy(&evb_model.active, cls);
    int expected = -1;

    if (policy == 0 && !event->data_driven && event->has_accept && event->hint_valid) {
        /* The hint is followed even to a disabled destination */
        expected = event->hint;
    } else if (!((enabled >> dest) & 1)) {
        model_mismatch("event %u on destination %d, which is not enabled", event->id, dest);
        return;
    } else if (policy == 0 || policy == 1) {
        uint32_t k = event->id % (uint32_t)bit_count(enabled);
        int candidate;

        for (candidate = 0; candidate < NUM_DESTS; candidate++) {
            if ((enabled >> candidate) & 1) {
                if (k == 0) {
                    expected = candidate;
                    break;
                }
                k--;
            }
        }
    }
    if (expected >= 0 && expected != dest) {
        model_mismatch("event %u class %d on destination %d, expected %d", event->id, cls, dest,
                       expected);
    }
}

/* A read of an event meets the fault of a member only if it came after the
 * fault was reported. Reads are numbered by the sends of the event. */
static int read_sees_fault(const model_fragment *fragment, int read)
{
    return fragment->fault_kind != FAULT_NONE && read >= fragment->fault_after;
}

/* Stored words a fragment can show. A broken link ends its data at a cell
 * boundary before the first cell that the link would have reached. */
static int stored_allowed(const model_fragment *fragment, uint32_t stored, int sees)
{
    uint32_t reach;

    if (!sees || fragment->fault_kind != FAULT_LINK) {
        return stored == fragment->stored;
    }
    reach = (fragment->fault_position + FRAGMENT_CHAINS) * CELL_WORDS;
    if (stored == fragment->stored) {
        return 1;
    }
    return stored < fragment->stored && stored % CELL_WORDS == 0 && stored <= reach;
}

/* Payload words that must match: after a broken link the words from the first
 * cell that it would have reached are not the fragment's */
static uint32_t checked_words(const model_fragment *fragment, uint32_t stored, int sees)
{
    uint32_t reach = (fragment->fault_position + FRAGMENT_CHAINS) * CELL_WORDS;

    if (sees && fragment->fault_kind == FAULT_LINK && stored > reach) {
        return reach;
    }
    return stored;
}

/* Compare one emitted fragment with a transferred one */
static int compare_fragment(const model_fragment *fragment, const uint32_t *header,
                            const uint32_t *payload, uint32_t event_bcid, uint32_t event_id,
                            int report, int read)
{
    int sees = read_sees_fault(fragment, read);
    uint32_t declared = header[1] & 0x1FFF;
    uint32_t stored = (header[1] >> 16) & 0x1FFF;
    uint32_t bcid = header[2] & 0xFFF;
    uint32_t flags = (header[2] >> 16) & 0x1F;
    uint32_t want_flags = expected_flags(fragment, event_bcid);
    uint32_t index;
    int differences = 0;

    if (declared != fragment->length || !stored_allowed(fragment, stored, sees) ||
        bcid != fragment->bcid) {
        differences++;
        if (report) {
            model_mismatch("event %u port %d: length %u stored %u BCID %u, expected %u %u %u",
                           event_id, fragment->port, declared, stored, bcid, fragment->length,
                           fragment->stored, fragment->bcid);
        }
        return differences;
    }
    if (flags != want_flags) {
        differences++;
        if (report) {
            model_mismatch("event %u port %d: fragment flags 0x%02X, expected 0x%02X", event_id,
                           fragment->port, flags, want_flags);
        }
    }
    for (index = 0; index < checked_words(fragment, stored, sees); index++) {
        uint32_t word = payload[8 * (index / 8) + index % 8];
        uint32_t want = fragment->payload[index];

        /* An uncorrectable data word is sent as read */
        if (sees && fragment->fault_kind == FAULT_DATA && index == fragment->fault_position) {
            want ^= fragment->fault_mask;
        }
        if (word != want) {
            differences++;
            if (report) {
                model_mismatch("event %u port %d: payload word %u is 0x%08X, expected 0x%08X",
                               event_id, fragment->port, index, word, want);
            }
            break;
        }
    }
    return differences;
}

/* Choose the transferred fragment that a port's part of the event came from */
static int pick_fragment(model_event *event, int port, int cls, const uint32_t *header,
                         const uint32_t *payload, uint32_t event_bcid)
{
    int_list *list = &event->candidates[port];
    int first_open = -1;
    int k;

    for (k = 0; k < list->count; k++) {
        model_fragment *fragment = &evb_model.fragments[list->items[k]];

        if (fragment->fate != FATE_OPEN) {
            continue;
        }
        fragment_apply_grant(fragment, &evb_model.active, cls);
        if (first_open < 0) {
            first_open = k;
        }
        if (!compare_fragment(fragment, header, payload, event_bcid, event->id, 0, 0)) {
            if (k != first_open) {
                int j;

                /* Earlier fragments can only have been orphans, or out of window in
                 * data-driven mode */
                for (j = first_open; j < k; j++) {
                    model_fragment *earlier = &evb_model.fragments[list->items[j]];

                    if (earlier->data_driven) {
                        earlier->out_of_window_required = 1;
                    } else {
                        earlier->orphan_required = 1;
                    }
                }
            }
            return list->items[k];
        }
    }
    if (first_open < 0) {
        model_mismatch("event %u: port %d is in the received mask, but no fragment of the port "
                       "is left for it",
                       event->id, port);
        return -1;
    }
    compare_fragment(&evb_model.fragments[list->items[first_open]], header, payload, event_bcid,
                     event->id, 1, 0);
    return -1;
}

/* An event and its error record must agree */
static void check_record_against_event(const model_event *event)
{
    if (!event->sent) {
        return;
    }
    if (event->record_type == 1) {
        model_mismatch("event %u was sent and also reported discarded", event->id);
    }
    if (event->record_type == 2) {
        if (!event->partial || event->record_received != event->received ||
            event->record_bcid != event->bcid || event->record_cls != event->cls) {
            model_mismatch("event %u: timeout record disagrees with the partial event", event->id);
        }
    }
    if (event->truncation_record) {
        if (event->partial || !event->truncated_any || event->record_received != event->received ||
            event->record_bcid != event->bcid || event->record_cls != event->cls) {
            model_mismatch("event %u: truncation record disagrees with the event", event->id);
        }
    }
}

static void check_zero(const uint32_t *words, int first, int last, const char *what,
                       uint32_t event_id)
{
    int index;

    for (index = first; index <= last; index++) {
        if (words[index]) {
            model_mismatch("event %u: %s word %d is 0x%08X, expected zero", event_id, what, index,
                           words[index]);
        }
    }
}

static uint32_t payload_keep(uint32_t words_in_beat)
{
    return words_in_beat >= 8 ? FULL_KEEP : (1u << (4 * words_in_beat)) - 1;
}

/* Spy views of events */

/* Primaries kept for the spy after they were sent */
#define SPY_RETAINED 256

typedef struct {
    int present;
    int fragment;
    uint32_t declared;
    uint32_t stored;
    uint32_t bcid;
    uint32_t flags;
    uint32_t *payload;
    int owned;
} spy_fragment;

typedef struct {
    uint32_t id;
    int cls;
    int dest;
    uint32_t bcid;
    uint32_t status;
    uint32_t received;
    uint32_t expected;
    spy_fragment fragments[MAX_PORTS];
} spy_event;

static spy_event spy_ring[SPY_RETAINED];
static int spy_ring_next;
static int spy_ring_count;

/* View of an event that has not been sent as a primary, rebuilt at each call */
static spy_event spy_view;

static void spy_free(spy_event *view)
{
    int port;

    for (port = 0; port < MAX_PORTS; port++) {
        if (view->fragments[port].owned) {
            free(view->fragments[port].payload);
        }
    }
    memset(view, 0, sizeof *view);
}

void model_spy_clear(void)
{
    int slot;

    for (slot = 0; slot < SPY_RETAINED; slot++) {
        spy_free(&spy_ring[slot]);
    }
    spy_ring_next = 0;
    spy_ring_count = 0;
    spy_free(&spy_view);
    evb_model.held_fault_count = 0;
}

/* A lost link in cell k cuts off cells k + 4, k + 8 and on */
static int link_cuts(int kind, uint32_t position, uint32_t cell)
{
    return kind == FAULT_LINK && cell > position && (cell - position) % FRAGMENT_CHAINS == 0;
}

int held_fault_cuts(const held_fault *fault, uint32_t cell)
{
    return link_cuts(fault->kind, fault->position, cell);
}

/* A cell of a held fault's fragment lies behind a lost link, its own or any
 * other reported for the fragment */
int held_cell_cut(const held_fault *fault, uint32_t cell)
{
    const model_fragment *fragment = &evb_model.fragments[fault->fragment];
    int index;

    if (link_cuts(fragment->fault_kind, fragment->fault_position, cell)) {
        return 1;
    }
    for (index = 0; index < evb_model.held_fault_count; index++) {
        const held_fault *other = &evb_model.held_faults[index];

        if (other->slot == fault->slot && other->port == fault->port &&
            other->freeze == fault->freeze && held_fault_cuts(other, cell)) {
            return 1;
        }
    }
    return 0;
}

/* Fill the fragments and status of a view from the member of each port. A
 * retained view copies the payload, because the fragment's own copy is freed
 * once no other send can read it. */
static void spy_fill(spy_event *view, const int *members, int partial, int retain)
{
    int port;

    view->status = partial ? STATUS_PARTIAL : 0;
    for (port = 0; port < MAX_PORTS; port++) {
        spy_fragment *part = &view->fragments[port];
        const model_fragment *fragment;

        if (members[port] < 0 || !((view->received >> port) & 1)) {
            continue;
        }
        fragment = &evb_model.fragments[members[port]];
        part->present = 1;
        part->fragment = members[port];
        part->declared = fragment->length;
        part->stored = fragment->stored;
        part->bcid = fragment->bcid;
        part->flags = expected_flags(fragment, view->bcid);
        if (fragment->payload && fragment->stored && retain) {
            part->payload = (uint32_t *)malloc(fragment->stored * sizeof(uint32_t));
            memcpy(part->payload, fragment->payload, fragment->stored * sizeof(uint32_t));
            part->owned = 1;
        } else {
            part->payload = fragment->payload;
        }
        if (part->flags & (FLAG_CRC_ERROR | FLAG_LENGTH_ERROR)) {
            view->status |= STATUS_FRAGMENT_ERROR;
        }
        if (part->flags & FLAG_BCID_MISMATCH) {
            view->status |= STATUS_BCID_MISMATCH;
        }
        if (part->flags & FLAG_TRUNCATED) {
            view->status |= STATUS_TRUNCATED;
        }
    }
}

/* Keep the expected contents of a primary as it is sent */
static void spy_retain(const model_event *event, int dest)
{
    spy_event *view = &spy_ring[spy_ring_next];
    int index;

    /* Drop the faults of the event that leaves the ring */
    for (index = 0; index < evb_model.held_fault_count; index++) {
        if (evb_model.held_faults[index].slot == spy_ring_next) {
            evb_model.held_faults[index].slot = -1;
        }
    }
    spy_free(view);
    view->id = event->id;
    view->cls = event->cls;
    view->dest = dest;
    view->bcid = event->bcid;
    view->received = event->received;
    view->expected = event->expected;
    spy_fill(view, event->members, event->partial, 1);
    spy_ring_next = (spy_ring_next + 1) % SPY_RETAINED;
    if (spy_ring_count < SPY_RETAINED) {
        spy_ring_count++;
    }
}

/* Destination that the policy of a class fixes, -1 for least-loaded */
static int spy_policy_dest(const model_event *event, int cls)
{
    uint32_t enabled = config_dest_enable(&evb_model.active);
    int policy = class_policy(&evb_model.active, cls);
    uint32_t k;
    int dest;

    if (policy == 0 && !event->data_driven && event->has_accept && event->hint_valid) {
        return event->hint;
    }
    if (policy > 1) {
        return -1;
    }
    k = event->id % (uint32_t)bit_count(enabled);
    for (dest = 0; dest < NUM_DESTS; dest++) {
        if ((enabled >> dest) & 1) {
            if (k == 0) {
                return dest;
            }
            k--;
        }
    }
    return -1;
}

/* Predict an event that no primary has shown yet from its accept and the
 * fragments transferred for it. Its fragments have all ended by its
 * dispatch, so the prediction is complete for a frozen event. */
static int spy_predict(model_event *event)
{
    const model_fragment *first = NULL;
    int members[MAX_PORTS];
    int port;

    spy_free(&spy_view);
    spy_view.id = event->id;
    for (port = 0; port < MAX_PORTS; port++) {
        int filed = first_filed(event, port);

        if (filed >= 0 && (!first || evb_model.fragments[filed].first_cycle < first->first_cycle)) {
            first = &evb_model.fragments[filed];
        }
    }
    if (event->has_accept && !event->data_driven) {
        spy_view.cls = event->accept_cls;
        spy_view.bcid = event->accept_bcid;
    } else if (first) {
        spy_view.cls = first->cls;
        spy_view.bcid = first->bcid;
    } else {
        return 0;
    }
    spy_view.expected = class_expected(&evb_model.active, spy_view.cls);
    spy_view.dest = spy_policy_dest(event, spy_view.cls);

    /* Take the first fragment of each expected port still open */
    for (port = 0; port < MAX_PORTS; port++) {
        int_list *list = &event->candidates[port];
        int k;

        members[port] = -1;
        if (!((spy_view.expected >> port) & 1)) {
            continue;
        }
        for (k = 0; k < list->count; k++) {
            model_fragment *fragment = &evb_model.fragments[list->items[k]];

            if (fragment->fate == FATE_OPEN) {
                fragment_apply_grant(fragment, &evb_model.active, spy_view.cls);
                members[port] = list->items[k];
                spy_view.received |= 1u << port;
                break;
            }
        }
    }
    spy_fill(&spy_view, members, spy_view.received != spy_view.expected, 0);
    return 1;
}

/* Held view: the contents a copy fixed, or a prediction */
static int spy_held_view(model_event *event)
{
    if (event->sent || event->record_type == 1) {
        return 0;
    }
    if (!event->contents_fixed) {
        return spy_predict(event);
    }
    spy_free(&spy_view);
    spy_view.id = event->id;
    spy_view.cls = event->cls;
    spy_view.dest = event->copy_header_dest;
    spy_view.bcid = event->bcid;
    spy_view.received = event->received;
    spy_view.expected = event->expected;
    spy_fill(&spy_view, event->members, event->partial, 0);
    return 1;
}

/* Newest event of an ID: one still held, else the last primary sent */
static const spy_event *spy_lookup(uint32_t id)
{
    int index = model_find_event_id(evb_model.run, id);
    int age;

    if (index >= 0 && spy_held_view(&evb_model.events[index])) {
        return &spy_view;
    }
    for (age = 1; age <= spy_ring_count; age++) {
        const spy_event *view = &spy_ring[(spy_ring_next - age + SPY_RETAINED) % SPY_RETAINED];

        if (view->id == id) {
            return view;
        }
    }
    return NULL;
}

int evb_model_spy_event(int event_id, int *info, int *ports)
{
    const spy_event *view = spy_lookup((uint32_t)event_id);

    *info = 0;
    *ports = 0;
    if (!view) {
        return 0;
    }
    *info = (int)(view->bcid | (uint32_t)view->cls << 16 |
                  (uint32_t)(view->dest < 0 ? 0 : view->dest) << 20 | view->status << 24);
    *ports = (int)(view->received | view->expected << 16);
    return 1;
}

int evb_model_spy_frag(int event_id, int port, int *len_word, int *info_word)
{
    const spy_event *view = spy_lookup((uint32_t)event_id);
    const spy_fragment *part;

    *len_word = 0;
    *info_word = 0;
    if (!view || port < 0 || port >= MAX_PORTS || !view->fragments[port].present) {
        return 0;
    }
    part = &view->fragments[port];
    *len_word = (int)(part->declared | part->stored << 16);
    *info_word = (int)(part->bcid | part->flags << 16 |
                       ((part->stored + CELL_WORDS - 1) / CELL_WORDS) << 23);
    return 1;
}

int evb_model_spy_word(int event_id, int port, int word, int *value, int *fault)
{
    const spy_event *view = spy_lookup((uint32_t)event_id);
    const spy_fragment *part;
    const model_fragment *fragment;
    uint32_t cell;
    uint32_t fault_cell;
    int index;

    *value = 0;
    *fault = 0;
    if (!view || port < 0 || port >= MAX_PORTS || !view->fragments[port].present || word < 0) {
        return 0;
    }
    part = &view->fragments[port];
    if ((uint32_t)word >= part->stored || !part->payload) {
        return 0;
    }
    *value = (int)part->payload[word];
    cell = (uint32_t)word / CELL_WORDS;

    /* Faults reported after the send of a frozen event */
    for (index = 0; index < evb_model.held_fault_count; index++) {
        const held_fault *held = &evb_model.held_faults[index];

        if (held->slot < 0 || view != &spy_ring[held->slot] || held->port != port) {
            continue;
        }
        if (held_fault_cuts(held, cell)) {
            *fault = 2;
        } else if (held->kind == FAULT_DATA && cell == held->position / CELL_WORDS) {
            if (*fault == 0) {
                *fault = 1;
            }
            if ((uint32_t)word == held->position) {
                *value ^= (int)held->mask;
            }
        }
    }
    if (*fault == 2) {
        *value = 0;
    }

    /* Faults reported at any time are met by the spy's reads */
    fragment = &evb_model.fragments[part->fragment];
    if (fragment->fault_kind == FAULT_NONE) {
        return 1;
    }
    evb_model.spy_ecc_open = 1;
    evb_model.stats_dirty = 1;
    fault_cell = fragment->fault_position / CELL_WORDS;
    if (fragment->fault_kind == FAULT_DATA && cell == fault_cell && *fault == 0) {
        *fault = 1;
        if ((uint32_t)word == fragment->fault_position) {
            *value ^= (int)fragment->fault_mask;
        }
    }

    /* The link of cell k leads to cell k + 4 of the same chain */
    if (fragment->fault_kind == FAULT_LINK && cell > fragment->fault_position &&
        (cell - fragment->fault_position) % FRAGMENT_CHAINS == 0) {
        *fault = 2;
        *value = 0;
    }
    return 1;
}

int evb_model_spy_match(int mode, int match, int event_id)
{
    const spy_event *view = spy_lookup((uint32_t)event_id);
    int selected = match & 3;

    if (!view) {
        return 0;
    }
    switch (mode) {
    case 0:
        return view->id == (uint32_t)match;
    case 1:
        return view->cls == selected;
    case 2:
        /* A least-loaded event not yet sent can go to any enabled destination */
        if (view->dest < 0) {
            return (int)((config_dest_enable(&evb_model.active) >> selected) & 1);
        }
        return view->dest == selected;
    default:
        return 0;
    }
}

/* Take a fault in the frozen event after its primary was sent. Its cells stay
 * allocated until the release, so the spy's reads and the freeing meet it. */
int model_spy_hold_fault(uint32_t id, int port, int kind, uint32_t position, uint32_t mask)
{
    const spy_fragment *part = NULL;
    held_fault *fault;
    uint32_t cells;
    int slot = -1;
    int age;
    int index;

    /* Find the newest sent primary of the ID */
    for (age = 1; age <= spy_ring_count && slot < 0; age++) {
        int candidate = (spy_ring_next - age + SPY_RETAINED) % SPY_RETAINED;

        if (spy_ring[candidate].id == id) {
            slot = candidate;
        }
    }
    if (slot < 0 || !spy_ring[slot].fragments[port].present) {
        return 0;
    }
    part = &spy_ring[slot].fragments[port];
    cells = (part->stored + CELL_WORDS - 1) / CELL_WORDS;
    if (FAULT_IN_LINK(kind) ? position >= cells : position >= part->stored) {
        model_mismatch("memory fault of kind %d at %u of port %d event %u lies outside its %u "
                       "stored words",
                       kind, position, port, id, part->stored);
        return -1;
    }

    /* One lost link per fragment */
    if (kind == FAULT_LINK) {
        if (evb_model.fragments[part->fragment].fault_kind == FAULT_LINK) {
            model_mismatch("second lost link in port %d event %u", port, id);
            return -1;
        }
        for (index = 0; index < evb_model.held_fault_count; index++) {
            fault = &evb_model.held_faults[index];
            if (fault->slot == slot && fault->port == port && fault->kind == FAULT_LINK &&
                fault->freeze == evb_model.spy_freezes) {
                model_mismatch("second lost link in port %d event %u", port, id);
                return -1;
            }
        }
    }
    if (evb_model.held_fault_count == HELD_FAULTS) {
        model_mismatch("more than %d memory faults in frozen events", HELD_FAULTS);
        return -1;
    }
    if (evb_model.spy_event_freeze == evb_model.spy_freezes && evb_model.spy_event_id != id) {
        model_mismatch("memory fault in sent event %u, but event %u is frozen", id,
                       evb_model.spy_event_id);
        return -1;
    }

    fault = &evb_model.held_faults[evb_model.held_fault_count++];
    memset(fault, 0, sizeof *fault);
    fault->slot = slot;
    fault->id = id;
    fault->port = port;
    fault->fragment = part->fragment;
    fault->kind = kind;
    fault->position = position;
    fault->mask = mask;
    fault->cells = cells;
    fault->freeze = evb_model.spy_freezes;
    fault->stat_epoch = evb_model.stat_epoch;
    fault->clean = evb_model.spy_reads_since_release == 0;
    evb_model.settled = 0;
    evb_model.stats_dirty = 1;
    return 1;
}

/* Header bits of a monitoring copy and of a chosen event */
#define HEADER_COPY 0x10u
#define HEADER_MONITORED 0x20u

/* Choice count of a class at the send of a primary, in send order. The count
 * after k sends does not depend on the order of the closes. */
static void count_choice(int cls)
{
    uint32_t prescale = evb_model.active.mon_prescale[cls];

    if (!prescale) {
        return;
    }
    evb_model.mon_count[cls]++;
    if ((uint32_t)evb_model.mon_count[cls] >= prescale) {
        evb_model.mon_count[cls] = 0;
        evb_model.run_chosen[cls]++;
        evb_model.stat_chosen[cls]++;
    }
}

/* A copy may still read the event after this send */
static int copy_may_follow(const model_event *event)
{
    return !event->copies && evb_model.active.mon_prescale[event->cls] &&
           event->dest != (int)evb_model.active.mon_dest;
}

/* Header checks that only a copy or only a primary has */
static int check_send_kind(const model_event *event, int dest, int cls, int header_dest, int copy,
                           int monitored)
{
    uint32_t monitor = evb_model.active.mon_dest;
    uint32_t prescale = evb_model.active.mon_prescale[cls];
    uint32_t id = event->id;

    if (copy) {
        if (event->copies) {
            model_mismatch("event %u was copied twice", id);
            return 1;
        }
        if (!monitored) {
            model_mismatch("copy of event %u has the monitored bit clear", id);
        }
        if (!prescale) {
            model_mismatch("copy of event %u of class %d, whose MON_PRESCALE is 0", id, cls);
        }
        if (dest != (int)monitor) {
            model_mismatch("copy of event %u on destination %d, MON_DEST is %u", id, dest,
                           monitor);
        }
        if (header_dest == (int)monitor) {
            model_mismatch("copy of event %u, whose own destination %d is MON_DEST", id,
                           header_dest);
        }
        if (event->sent && event->dest != header_dest) {
            model_mismatch("copy of event %u names destination %d, the primary left on %d", id,
                           header_dest, event->dest);
        }
        if (event->record_type == 1) {
            model_mismatch("copy of event %u, which was discarded", id);
        }
        return 0;
    }
    if (event->sent) {
        model_mismatch("event %u was sent twice", id);
        return 1;
    }
    if (header_dest != dest) {
        model_mismatch("event %u on destination %d names destination %d", id, dest, header_dest);
    }
    if (monitored && (!prescale || dest != (int)monitor)) {
        model_mismatch("event %u on destination %d has the monitored bit, MON_DEST %u and "
                       "MON_PRESCALE %u",
                       id, dest, monitor, prescale);
    }
    if (!monitored && prescale == 1 && dest == (int)monitor) {
        model_mismatch("event %u on MON_DEST lacks the monitored bit, every event of class %d is "
                       "chosen",
                       id, cls);
    }
    if (event->copies && event->copy_header_dest != dest) {
        model_mismatch("event %u left on destination %d, its copy named %d", id, dest,
                       event->copy_header_dest);
    }
    return 0;
}

int evb_model_event_words(int dest, const uint32_t *words, const uint32_t *keep, int beats,
                          long long first_cycle, long long last_cycle)
{
    long long before = evb_model.mismatches;
    const uint32_t *header = words;
    const uint32_t *trailer;
    uint32_t id;
    uint32_t bcid;
    uint32_t received;
    uint32_t expected;
    uint32_t status = 0;
    uint32_t want_status;
    int partial;
    int cls;
    int copy;
    int monitored;
    int header_dest;
    int first_send;
    int read;
    int index;
    int beat;
    int port;
    int members[MAX_PORTS];
    long long last_member = -1;
    model_event *event;

    evb_model.settled = 0;
    evb_model.stats_dirty = 1;
    if (beats < 2) {
        model_mismatch("event on destination %d has %d beats", dest, beats);
        return 1;
    }
    if (dest < 0 || dest >= evb_model.num_dests) {
        model_mismatch("event on destination %d, which the block does not have", dest);
        return 1;
    }

    /* Event header */
    cls = (int)(header[0] & 3);
    header_dest = (int)((header[0] >> 2) & 3);
    copy = (header[0] & HEADER_COPY) != 0;
    monitored = (header[0] & HEADER_MONITORED) != 0;
    id = header[1];
    bcid = header[2] & 0xFFF;
    received = header[3] & 0xFFFF;
    expected = header[3] >> 16;
    partial = (int)((header[4] >> 4) & 1);
    if (keep[0] != FULL_KEEP) {
        model_mismatch("event %u: header tkeep 0x%08X", id, keep[0]);
    }
    if ((header[0] >> 16) != EVENT_MARKER || ((header[0] >> 8) & 0xFF) != FORMAT_VERSION ||
        (header[0] & 0xC0)) {
        model_mismatch("event %u: header word 0 is 0x%08X on destination %d", id, header[0], dest);
    }
    if (header[2] & ~0xFFFu) {
        model_mismatch("event %u: header word 2 is 0x%08X", id, header[2]);
    }
    if (header[4] & ~0x10u) {
        model_mismatch("event %u: header word 4 is 0x%08X", id, header[4]);
    }
    check_zero(header, 5, 7, "header", id);

    index = model_get_event(evb_model.run, model_unwrap(id));
    event = &evb_model.events[index];
    if (check_send_kind(event, dest, cls, header_dest, copy, monitored)) {
        return 1;
    }
    first_send = !event->contents_fixed;
    read = event->sends;

    /* Class, BCID, masks and destination */
    model_check_identity(index, cls, bcid, copy ? "copy of event" : "event");
    if (expected != class_expected(&evb_model.active, cls)) {
        model_mismatch("event %u: expected port mask 0x%04X, class %d has 0x%04X", id, expected,
                       cls, class_expected(&evb_model.active, cls));
    }
    check_destination(event, cls, header_dest);
    if (received & ~(evb_model.active.port_enable & evb_model.port_mask)) {
        model_mismatch("event %u: received mask 0x%04X has ports that are not enabled", id,
                       received);
    } else if (received & ~class_expected(&evb_model.active, cls)) {
        model_mismatch("event %u: received mask 0x%04X has ports that class %d does not expect",
                       id, received, cls);
    }
    if (!partial && (received & expected) != expected) {
        model_mismatch("event %u: complete event has ports 0x%04X of 0x%04X", id, received,
                       expected);
    }
    if (partial && !class_forward(&evb_model.active, cls)) {
        model_mismatch("event %u: partial event of class %d, which discards on timeout", id, cls);
    }
    if (partial && (received & expected) == expected) {
        model_mismatch("event %u: partial event with every expected port", id);
    }

    /* The second send of an event shows the contents of the first */
    if (!first_send && (received != event->received || partial != event->partial ||
                        cls != event->cls || bcid != event->bcid)) {
        model_mismatch("event %u: %s has class %d BCID %u ports 0x%04X partial %d, the %s had "
                       "%d %u 0x%04X %d",
                       id, copy ? "copy" : "primary", cls, bcid, received, partial,
                       copy ? "primary" : "copy", event->cls, event->bcid, event->received,
                       event->partial);
        return 1;
    }

    /* Fragments in ascending port order */
    for (port = 0; port < MAX_PORTS; port++) {
        members[port] = -1;
    }
    beat = 1;
    for (port = 0; port < MAX_PORTS; port++) {
        const uint32_t *fragment_header;
        uint32_t stored;
        uint32_t payload_beats;
        uint32_t flags;
        uint32_t k;

        members[port] = -1;
        if (!((received >> port) & 1)) {
            continue;
        }
        if (beat >= beats - 1) {
            model_mismatch("event %u ends before the fragment of port %d", id, port);
            break;
        }
        fragment_header = words + 8 * beat;
        if (keep[beat] != FULL_KEEP) {
            model_mismatch("event %u port %d: fragment header tkeep 0x%08X", id, port, keep[beat]);
        }
        if ((fragment_header[0] >> 16) != FRAGMENT_MARKER ||
            (fragment_header[0] & 0xFFFF) != (uint32_t)port) {
            model_mismatch("event %u: fragment header word 0 is 0x%08X, expected port %d", id,
                           fragment_header[0], port);
        }
        if (fragment_header[1] & 0xE000E000u) {
            model_mismatch("event %u port %d: fragment header word 1 is 0x%08X", id, port,
                           fragment_header[1]);
        }
        if (fragment_header[2] & 0xFFE0F000u) {
            model_mismatch("event %u port %d: fragment header word 2 is 0x%08X", id, port,
                           fragment_header[2]);
        }
        check_zero(fragment_header, 3, 7, "fragment header", id);
        stored = (fragment_header[1] >> 16) & 0x1FFF;
        flags = (fragment_header[2] >> 16) & 0x1F;
        payload_beats = (stored + 7) / 8;
        beat++;
        if (beat + (int)payload_beats > beats - 1) {
            model_mismatch("event %u port %d: %u stored words run past the trailer", id, port,
                           stored);
            break;
        }

        /* Payload beats, padding and byte enables */
        for (k = 0; k < payload_beats; k++) {
            uint32_t words_in_beat = stored - 8 * k < 8 ? stored - 8 * k : 8;
            uint32_t want_keep = k + 1 == payload_beats ? payload_keep(words_in_beat) : FULL_KEEP;

            if (keep[beat + (int)k] != want_keep) {
                model_mismatch("event %u port %d: payload beat %u tkeep 0x%08X, expected 0x%08X",
                               id, port, k, keep[beat + (int)k], want_keep);
            }
            check_zero(words + 8 * (beat + (int)k), (int)words_in_beat, 7, "payload padding", id);
        }

        /* Match a transferred fragment, or the member that the first send used */
        if (first_send) {
            members[port] =
                pick_fragment(event, port, cls, fragment_header, words + 8 * beat, bcid);
        } else if (event->members[port] >= 0 &&
                   !evb_model.fragments[event->members[port]].payload) {
            /* Freed after a send that no copy could follow, which is reported above */
            members[port] = event->members[port];
        } else if (event->members[port] >= 0 &&
                   !compare_fragment(&evb_model.fragments[event->members[port]], fragment_header,
                                     words + 8 * beat, bcid, id, 1, read)) {
            members[port] = event->members[port];
        }
        if (members[port] >= 0 &&
            read_sees_fault(&evb_model.fragments[members[port]], read)) {
            model_fragment *member = &evb_model.fragments[members[port]];

            if (!member->fault_reads || (int)stored < member->sent_stored) {
                member->sent_stored = (int)stored;
            }
            member->fault_reads++;
        }
        beat += (int)payload_beats;

        if (flags & (FLAG_CRC_ERROR | FLAG_LENGTH_ERROR)) {
            status |= STATUS_FRAGMENT_ERROR;
        }
        if (flags & FLAG_BCID_MISMATCH) {
            status |= STATUS_BCID_MISMATCH;
        }
        if (flags & FLAG_TRUNCATED) {
            status |= STATUS_TRUNCATED;
        }
    }

    /* An uncorrectable error met by this read marks this event alone */
    for (port = 0; port < MAX_PORTS; port++) {
        const model_fragment *member;

        if (!((received >> port) & 1) || members[port] < 0) {
            continue;
        }
        member = &evb_model.fragments[members[port]];
        if (!read_sees_fault(member, read)) {
            continue;
        }
        if (member->fault_kind == FAULT_CORRECTED || member->fault_kind == FAULT_LINK_CORRECTED) {
            evb_model.irq_memory |= IRQ_ECC_CORRECTED;
        } else {
            evb_model.irq_memory |= IRQ_ECC_UNCORRECTABLE;
            status |= STATUS_DATA_ERROR;
        }
    }

    /* Trailer */
    if (beat != beats - 1) {
        model_mismatch("event %u: trailer at beat %d, the fragments end at beat %d", id, beats - 1,
                       beat);
    }
    trailer = words + 8 * (beats - 1);
    if (partial) {
        status |= STATUS_PARTIAL;
    }
    want_status = status;
    if (keep[beats - 1] != FULL_KEEP) {
        model_mismatch("event %u: trailer tkeep 0x%08X", id, keep[beats - 1]);
    }
    if (trailer[0] != TRAILER_MARKER << 16) {
        model_mismatch("event %u: trailer word 0 is 0x%08X", id, trailer[0]);
    }
    if (trailer[1] != want_status) {
        model_mismatch("event %u: trailer status 0x%08X, expected 0x%08X", id, trailer[1],
                       want_status);
    }
    if (trailer[2] != (uint32_t)(beats - 1)) {
        model_mismatch("event %u: trailer beat count %u, the event has %d", id, trailer[2],
                       beats - 1);
    }
    if (trailer[3] != crc32_words(words, 8 * (beats - 1))) {
        model_mismatch("event %u: event CRC 0x%08X, expected 0x%08X", id, trailer[3],
                       crc32_words(words, 8 * (beats - 1)));
    }
    check_zero(trailer, 4, 7, "trailer", id);

    /* The first send fixes the contents, and later fragments cannot join */
    event = &evb_model.events[index];
    if (first_send) {
        event->contents_fixed = 1;
        event->cls = cls;
        event->bcid = bcid;
        event->received = received;
        event->expected = expected;
        event->partial = partial;
        for (port = 0; port < MAX_PORTS; port++) {
            model_fragment *fragment;

            event->members[port] = members[port];
            if (members[port] < 0) {
                continue;
            }
            fragment = &evb_model.fragments[members[port]];
            fragment->fate = FATE_SENT;
            if (fragment->truncated) {
                event->truncated_any = 1;
            }
        }
    }
    for (port = 0; port < MAX_PORTS; port++) {
        if (event->members[port] >= 0 &&
            evb_model.fragments[event->members[port]].last_cycle > last_member) {
            last_member = evb_model.fragments[event->members[port]].last_cycle;
        }
    }
    event->sends++;

    if (copy) {
        event->copies = 1;
        event->copy_read = read;
        event->copy_header_dest = header_dest;
        event->copy_first = first_cycle;
        event->copy_last = last_cycle;
        evb_model.run_copies[cls]++;
        evb_model.stat_copies[cls]++;
    } else {
        event->sent = 1;
        event->dest = dest;
        event->monitored = monitored;
        event->primary_read = read;
        event->sent_stat_epoch = evb_model.stat_epoch;
        event->sent_first = first_cycle;
        event->sent_last = last_cycle;
        count_choice(cls);
        if (monitored) {
            evb_model.run_monitored[cls]++;
            evb_model.stat_monitored[cls]++;
        }
        spy_retain(event, dest);
    }

    /* Keep the payload while the other send of the event may still come */
    if (event->sent && !copy_may_follow(event)) {
        for (port = 0; port < MAX_PORTS; port++) {
            if (event->members[port] >= 0) {
                free(evb_model.fragments[event->members[port]].payload);
                evb_model.fragments[event->members[port]].payload = NULL;
            }
        }
    }

    /* Close window: after the last member, and before the first beat out */
    if (!partial) {
        event->close_lo = last_member;
        if (first_send) {
            event->close_hi = last_member + ORDER_MARGIN;
        }
    } else if (event->has_accept) {
        event->close_lo = event->accept_cycle + (long long)event->timeout;
        if (first_send) {
            event->close_hi = NEVER_CYCLE;
        }
    } else {
        event->close_lo = -NEVER_CYCLE;
        if (first_send) {
            event->close_hi = NEVER_CYCLE;
        }
    }
    if (first_cycle < event->close_hi) {
        event->close_hi = first_cycle;
    }
    if (copy) {
        return evb_model.mismatches > before;
    }

    /* Order within the class on this destination, for primaries only */
    if (evb_model.order_valid[dest][cls]) {
        if (class_id_ordered(&evb_model.active, cls)) {
            if (!id_newer(id, evb_model.order_last_id[dest][cls])) {
                model_mismatch("destination %d class %d: event %u after event %u breaks ID order",
                               dest, cls, id, evb_model.order_last_id[dest][cls]);
            }
        } else if (event->close_hi < evb_model.order_max_close_lo[dest][cls]) {
            model_mismatch("destination %d class %d: event %u closed by cycle %lld but left after "
                           "an event that closed at cycle %lld or later",
                           dest, cls, id, event->close_hi,
                           evb_model.order_max_close_lo[dest][cls]);
        }
    }
    if (!evb_model.order_valid[dest][cls] ||
        event->close_lo > evb_model.order_max_close_lo[dest][cls]) {
        evb_model.order_max_close_lo[dest][cls] = event->close_lo;
    }
    evb_model.order_valid[dest][cls] = 1;
    evb_model.order_last_id[dest][cls] = id;

    check_record_against_event(event);
    return evb_model.mismatches > before;
}

/* Error records */

int model_match_record(int record_index)
{
    model_record *record = &evb_model.records[record_index];
    uint32_t w0 = record->words[0];
    int type = (int)(w0 & 0xF);
    int cls = (int)((w0 >> 4) & 3);
    int port = (int)((w0 >> 8) & 0xF);
    uint32_t missing = w0 >> 16;
    uint32_t id = record->words[1];
    uint32_t bcid = record->words[2] & 0xFFF;
    uint32_t received = record->words[2] >> 16;
    int index;
    model_event *event;
    const model_config *config;

    if (record->matched) {
        return 1;
    }

    if (type == 5) {
        int k;

        for (k = 0; k < evb_model.rejection_count; k++) {
            expected_rejection *rejection = &evb_model.rejections[k];

            if (!rejection->matched && rejection->cls == cls && rejection->id == id &&
                rejection->bcid == bcid) {
                rejection->matched = 1;
                record->matched = 1;
                return 1;
            }
        }
        return 0;
    }

    /* Orphan and out-of-window records name a header of one port. Whether
     * its timing allowed the drop is checked at the finish. */
    if (type == 4 || type == 6) {
        int k;

        index = model_find_event_id(evb_model.run, id);
        if (index < 0) {
            return 0;
        }
        event = &evb_model.events[index];
        for (k = 0; k < event->candidates[port].count; k++) {
            model_fragment *fragment = &evb_model.fragments[event->candidates[port].items[k]];

            if (fragment->fate != FATE_OPEN || fragment->cls != cls || fragment->bcid != bcid ||
                fragment->data_driven != (type == 6)) {
                continue;
            }
            fragment->fate = type == 4 ? FATE_ORPHAN : FATE_OUT_OF_WINDOW;
            record->matched = 1;
            return 1;
        }
        for (k = 0; k < event->candidates[port].count; k++) {
            const model_fragment *fragment =
                &evb_model.fragments[event->candidates[port].items[k]];

            if (fragment->fate == FATE_OPEN && fragment->data_driven != (type == 6)) {
                model_mismatch("%s record for port %d event %u in %s mode",
                               type == 4 ? "orphan" : "out-of-window", port, id,
                               fragment->data_driven ? "data-driven" : "trigger-driven");
                record->matched = 1;
                return 1;
            }
        }
        return 0;
    }

    /* Timeout and truncation records */
    index = model_get_event(evb_model.run, model_unwrap(id));
    event = &evb_model.events[index];
    if (event->record_type || event->truncation_record) {
        model_mismatch("second error record for event %u", id);
        record->matched = 1;
        return 1;
    }
    model_check_identity(index, cls, bcid, "record of event");
    event->record_received = received;
    event->record_bcid = bcid;
    event->record_cls = cls;
    event->record_missing = missing;
    event->record_stat_epoch = record->stat_epoch;
    record->matched = 1;
    if (type == 3) {
        event->truncation_record = 1;
        check_record_against_event(event);
        return 1;
    }

    event->record_type = type;
    event->record_cycle = record->cycle;
    config = event_config(event);
    if (missing != (class_expected(config, cls) & ~received)) {
        model_mismatch("timeout record of event %u: missing ports 0x%04X, expected 0x%04X", id,
                       missing, class_expected(config, cls) & ~received);
    }
    if (type == 1 && class_forward(config, cls)) {
        model_mismatch("event %u of class %d was discarded, the class forwards partial events", id,
                       cls);
    }
    if (type == 2 && !class_forward(config, cls)) {
        model_mismatch("event %u of class %d was forwarded, the class discards on timeout", id,
                       cls);
    }

    if (received & ~class_expected(config, cls)) {
        model_mismatch("timeout record of event %u: received ports 0x%04X, class %d expects "
                       "0x%04X",
                       id, received, cls, class_expected(config, cls));
    }

    /* Fragments of a discarded event are accounted by its record */
    if (type == 1) {
        int member_port;

        if (event->copies) {
            model_mismatch("event %u was discarded, but a copy of it was sent", id);
        }

        for (member_port = 0; member_port < MAX_PORTS; member_port++) {
            int_list *list = &event->candidates[member_port];
            int k;
            int found = 0;

            if (!((received >> member_port) & 1)) {
                continue;
            }
            for (k = 0; k < list->count && !found; k++) {
                model_fragment *fragment = &evb_model.fragments[list->items[k]];

                if (fragment->fate == FATE_OPEN) {
                    fragment->fate = FATE_DISCARDED;
                    fragment_apply_grant(fragment, config, cls);
                    if (fragment->truncated) {
                        event->truncated_any = 1;
                    }
                    found = 1;
                }
            }
            if (!found) {
                model_mismatch("discarded event %u lists port %d, which sent no fragment for it",
                               id, member_port);
            }
        }
        event->bcid = bcid;
        event->cls = cls;
        event->received = received;
        event->close_lo = event->has_accept ? event->accept_cycle + (long long)event->timeout
                                            : -NEVER_CYCLE;
    }
    check_record_against_event(event);
    return 1;
}

int evb_model_error_record(int w0, int w1, int w2, int w3)
{
    long long before = evb_model.mismatches;
    uint32_t word0 = (uint32_t)w0;
    uint32_t word2 = (uint32_t)w2;
    int type = (int)(word0 & 0xF);
    model_record *record;

    evb_model.settled = 0;
    evb_model.stats_dirty = 1;

    /* Layout of the record */
    if (type < 1 || type > 6) {
        model_mismatch("error record of type %d", type);
        return 1;
    }
    if (word0 & 0xF0C0u) {
        model_mismatch("error record word 0 is 0x%08X", word0);
    }
    if (word2 & 0xF000u) {
        model_mismatch("error record word 2 is 0x%08X", word2);
    }
    if (type != 4 && type != 6 && (word0 & 0xF00u)) {
        model_mismatch("error record of type %d names port %u", type, (word0 >> 8) & 0xF);
    }
    if (type > 2 && (word0 >> 16)) {
        model_mismatch("error record of type %d has missing ports 0x%04X", type, word0 >> 16);
    }
    if (type > 3 && (word2 >> 16)) {
        model_mismatch("error record of type %d has received ports 0x%04X", type, word2 >> 16);
    }
    if (evb_model.record_time_valid && (uint32_t)w3 - evb_model.record_time >= 0x80000000u) {
        model_mismatch("error record time %u is before the previous record at %u", (uint32_t)w3,
                       evb_model.record_time);
    }
    evb_model.record_time_valid = 1;
    evb_model.record_time = (uint32_t)w3;

    evb_model.records = (model_record *)model_grow(evb_model.records, &evb_model.record_capacity,
                                                   evb_model.record_count + 1,
                                                   sizeof(model_record));
    record = &evb_model.records[evb_model.record_count++];
    record->words[0] = word0;
    record->words[1] = (uint32_t)w1;
    record->words[2] = word2;
    record->words[3] = (uint32_t)w3;
    record->matched = 0;
    record->stat_epoch = evb_model.stat_epoch;
    record->cycle = evb_model.pending_record_cycle;
    evb_model.pending_record_cycle = -1;
    model_match_record(evb_model.record_count - 1);
    return evb_model.mismatches > before;
}
