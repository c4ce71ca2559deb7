/* Reference model self-test */

#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#define EVB_MODEL_NO_DPI
#include "evb_model.h"

#define NUM_PORTS 4
#define NUM_DESTS 4
#define NUM_CELLS 1024
#define NUM_HANDLES 64
#define MAX_WORDS (4096 + 16)
#define MAX_BEATS (2 + NUM_PORTS * 520)

typedef struct {
    uint32_t words[MAX_WORDS];
    int count;
} fragment;

typedef struct {
    uint32_t words[8 * MAX_BEATS];
    uint32_t keep[MAX_BEATS];
    int beats;
} event;

static int failures;
static long long cycle = 100;

static void expect(const char *name, int condition)
{
    printf("test_model: %-60s %s\n", name, condition ? "ok" : "FAILED");
    if (!condition) {
        failures++;
    }
}

/* Stimulus */

static void make_fragment(fragment *out, int cls, uint32_t id, uint32_t bcid, uint32_t length,
                          uint32_t seed)
{
    uint32_t index;

    out->words[0] = 0xEB1D0000u | (uint32_t)cls;
    out->words[1] = id;
    out->words[2] = (length << 16) | bcid;
    out->words[0] |= (uint32_t)evb_model_header_check((int)out->words[0], (int)out->words[1],
                                                      (int)out->words[2])
                     << 8;
    for (index = 0; index < length; index++) {
        out->words[3 + index] = seed * 0x9E3779B9u + index * 0x01000193u;
    }
    out->count = (int)length + 4;
    out->words[out->count - 1] = evb_model_crc32_words(out->words, out->count - 1);
}

static void send(int port, const fragment *in)
{
    evb_model_fragment_words(port, in->words, in->count, cycle, cycle + in->count - 1);
    cycle += in->count + 2;
}

/* Write while idle, so the block loads it in the next cycle */
static int write_reg(int addr, int data)
{
    evb_model_reg_write(addr, data, 0xF, 1, cycle);
    cycle++;
    evb_model_drained(cycle);
    cycle++;
    return 0;
}

/* Expected output, built by hand from the output format */

static uint32_t *beat_of(event *out, int beat)
{
    return out->words + 8 * beat;
}

static void encode_event(event *out, int dest, int cls, uint32_t id, uint32_t bcid,
                         const fragment *const *parts, uint32_t expected_mask, int partial,
                         uint32_t frag_max)
{
    uint32_t received = 0;
    uint32_t status = partial ? 0x10u : 0;
    int beat = 1;
    int port;

    memset(out, 0, sizeof *out);
    for (port = 0; port < NUM_PORTS; port++) {
        if (parts[port]) {
            received |= 1u << port;
        }
    }
    beat_of(out, 0)[0] = 0xEBE50100u | ((uint32_t)dest << 2) | (uint32_t)cls;
    beat_of(out, 0)[1] = id;
    beat_of(out, 0)[2] = bcid;
    beat_of(out, 0)[3] = (expected_mask << 16) | received;
    beat_of(out, 0)[4] = partial ? 0x10u : 0;
    out->keep[0] = 0xFFFFFFFFu;

    for (port = 0; port < NUM_PORTS; port++) {
        const fragment *part = parts[port];
        uint32_t length;
        uint32_t received_words;
        uint32_t grant;
        uint32_t stored;
        uint32_t flags = 0;
        uint32_t index;

        if (!part) {
            continue;
        }
        length = (part->words[2] >> 16) & 0x1FFF;
        received_words = (uint32_t)part->count - 4;
        grant = (length + 15) / 16;
        grant = (grant > frag_max ? frag_max : grant) * 16;
        stored = received_words < length ? received_words : length;
        stored = stored < grant ? stored : grant;
        if (length > grant) {
            flags |= 0x01;
        }
        if ((part->words[2] & 0xFFF) != bcid) {
            flags |= 0x02;
        }
        if (received_words != length) {
            flags |= 0x08;
        }
        if (evb_model_crc32_words(part->words, part->count - 1) != part->words[part->count - 1]) {
            flags |= 0x10;
        }
        if (flags & 0x18) {
            status |= 0x02;
        }
        if (flags & 0x02) {
            status |= 0x04;
        }
        if (flags & 0x01) {
            status |= 0x08;
        }
        beat_of(out, beat)[0] = 0xEBF40000u | (uint32_t)port;
        beat_of(out, beat)[1] = (stored << 16) | length;
        beat_of(out, beat)[2] = (flags << 16) | (part->words[2] & 0xFFF);
        out->keep[beat] = 0xFFFFFFFFu;
        beat++;
        for (index = 0; index < stored; index++) {
            beat_of(out, beat + (int)(index / 8))[index % 8] = part->words[3 + index];
        }
        for (index = 0; index < (stored + 7) / 8; index++) {
            uint32_t words_in_beat = stored - 8 * index < 8 ? stored - 8 * index : 8;

            out->keep[beat + (int)index] =
                words_in_beat == 8 ? 0xFFFFFFFFu : (1u << (4 * words_in_beat)) - 1;
        }
        beat += (int)((stored + 7) / 8);
    }
    beat_of(out, beat)[0] = 0xEBEE0000u;
    beat_of(out, beat)[1] = status;
    beat_of(out, beat)[2] = (uint32_t)beat;
    beat_of(out, beat)[3] = evb_model_crc32_words(out->words, 8 * beat);
    out->keep[beat] = 0xFFFFFFFFu;
    out->beats = beat + 1;
}

static void reseal(event *out)
{
    int beat = out->beats - 1;

    beat_of(out, beat)[3] = evb_model_crc32_words(out->words, 8 * beat);
}

static int emit(int dest, const event *in)
{
    int result = evb_model_event_words(dest, in->words, in->keep, in->beats, cycle, cycle + in->beats);

    cycle += in->beats + 4;
    return result;
}

static void restart(void)
{
    evb_model_init(NUM_PORTS, NUM_DESTS, NUM_CELLS, NUM_HANDLES);
    cycle = 100;
}

/* Steps of an eighth of the ID space need the widest header ID window */
#define REG_ID_WINDOW 0x130
#define WIDEST_WINDOW 0x20000000

static void restart_wide(void)
{
    restart();
    write_reg(REG_ID_WINDOW, WIDEST_WINDOW);
}

static int read_ok(int addr, int want)
{
    int value;
    int exact;

    evb_model_reg_expect(addr, &value, &exact);
    return exact && value == want && evb_model_check_read(addr, want) == 0;
}

/* Four fragments of one event, default configuration */
static void build_full(fragment parts[NUM_PORTS], const fragment *list[NUM_PORTS], uint32_t id,
                       uint32_t length)
{
    int port;

    for (port = 0; port < NUM_PORTS; port++) {
        make_fragment(&parts[port], 0, id, 7, length + (uint32_t)port, id * 16 + (uint32_t)port);
        list[port] = &parts[port];
    }
}

static fragment parts[NUM_PORTS];
static fragment extra;
static event out;
static event copy;

static void test_good_events(void)
{
    const fragment *list[NUM_PORTS];
    uint32_t id;
    int bad = 0;
    int port;

    restart();
    for (id = 10; id < 14; id++) {
        build_full(parts, list, id, 9 + id);
        for (port = 0; port < NUM_PORTS; port++) {
            send(port, &parts[port]);
        }
        encode_event(&out, (int)(id % 4), 0, id, 7, list, 0xF, 0, 32);
        bad |= emit((int)(id % 4), &out);
    }
    expect("good events are allowed", bad == 0);
    expect("finish after good events has no mismatch", evb_model_finish() == 0);
    expect("FRAGS_ACCEPTED of port 0 is 4", read_ok(0x400, 4));
    expect("FRAGS_DROPPED of port 3 is 0", read_ok(0x434, 0));
    expect("EVENTS_SENT of class 0 is 4", read_ok(0x504, 4));
    expect("FREE_CELLS is every cell after drain", read_ok(0x018, NUM_CELLS));
    expect("FREE_HANDLES is every handle after drain", read_ok(0x01C, NUM_HANDLES));
    expect("wrong FRAGS_ACCEPTED read is reported", evb_model_check_read(0x400, 5) != 0);
}

static void test_corruption(void)
{
    const fragment *list[NUM_PORTS];
    int port;

    restart();
    build_full(parts, list, 40, 20);
    for (port = 0; port < NUM_PORTS; port++) {
        send(port, &parts[port]);
    }
    encode_event(&out, 0, 0, 40, 7, list, 0xF, 0, 32);

    copy = out;
    beat_of(&copy, 2)[3] ^= 0x00010000u;
    reseal(&copy);
    expect("corrupted payload byte is reported", emit(0, &copy) != 0);

    restart();
    for (port = 0; port < NUM_PORTS; port++) {
        send(port, &parts[port]);
    }
    copy = out;
    beat_of(&copy, copy.beats - 1)[3] ^= 1;
    expect("wrong event CRC is reported", emit(0, &copy) != 0);

    restart();
    for (port = 0; port < NUM_PORTS; port++) {
        send(port, &parts[port]);
    }
    copy = out;
    copy.keep[4] = 0xFFFFFFFFu;
    expect("wrong tkeep is reported", emit(0, &copy) != 0);

    restart();
    for (port = 0; port < NUM_PORTS; port++) {
        send(port, &parts[port]);
    }
    expect("the same event passes on a clean model", emit(0, &out) == 0);
    expect("duplicate emission is reported", emit(0, &out) != 0);
}

static void test_missing(void)
{
    const fragment *list[NUM_PORTS];
    int port;

    restart();
    build_full(parts, list, 44, 12);
    for (port = 0; port < NUM_PORTS; port++) {
        send(port, &parts[port]);
    }
    list[2] = NULL;
    encode_event(&out, 0, 0, 44, 7, list, 0xF, 0, 32);
    expect("complete event without port 2 is reported", emit(0, &out) != 0);

    restart();
    build_full(parts, list, 45, 12);
    for (port = 0; port < NUM_PORTS; port++) {
        send(port, &parts[port]);
    }
    expect("event that never leaves is reported at finish", evb_model_finish() != 0);
}

static void test_order(void)
{
    const fragment *list[NUM_PORTS];
    event later;
    int port;

    /* ID order on one destination */
    restart();
    write_reg(0x108, 0x1);
    write_reg(0x200, 0x17);
    build_full(parts, list, 20, 5);
    for (port = 0; port < NUM_PORTS; port++) {
        send(port, &parts[port]);
    }
    encode_event(&out, 0, 0, 20, 7, list, 0xF, 0, 32);
    build_full(parts, list, 21, 6);
    for (port = 0; port < NUM_PORTS; port++) {
        send(port, &parts[port]);
    }
    encode_event(&later, 0, 0, 21, 7, list, 0xF, 0, 32);
    expect("event 21 first is allowed by itself", emit(0, &later) == 0);
    expect("event 20 after 21 breaks ID order", emit(0, &out) != 0);

    /* Completion order on one destination */
    restart();
    write_reg(0x108, 0x1);
    build_full(parts, list, 30, 5);
    for (port = 0; port < NUM_PORTS; port++) {
        send(port, &parts[port]);
    }
    encode_event(&out, 0, 0, 30, 7, list, 0xF, 0, 32);
    cycle += 1000;
    build_full(parts, list, 31, 6);
    for (port = 0; port < NUM_PORTS; port++) {
        send(port, &parts[port]);
    }
    encode_event(&later, 0, 0, 31, 7, list, 0xF, 0, 32);
    expect("later-completed event first is allowed by itself", emit(0, &later) == 0);
    expect("earlier-completed event afterwards breaks completion order", emit(0, &out) != 0);

    /* Modulo destination */
    restart();
    build_full(parts, list, 50, 5);
    for (port = 0; port < NUM_PORTS; port++) {
        send(port, &parts[port]);
    }
    encode_event(&out, 1, 0, 50, 7, list, 0xF, 0, 32);
    expect("event on the wrong modulo destination is reported", emit(1, &out) != 0);
}

static void test_flags_and_records(void)
{
    const fragment *list[NUM_PORTS];
    int port;

    /* CRC error, early tlast and BCID mismatch are kept and flagged */
    restart();
    build_full(parts, list, 60, 10);
    parts[1].words[parts[1].count - 1] ^= 0x5A;
    parts[2].count -= 3;
    parts[2].words[parts[2].count - 1] = evb_model_crc32_words(parts[2].words, parts[2].count - 1);
    make_fragment(&parts[3], 0, 60, 9, 4, 3);
    for (port = 0; port < NUM_PORTS; port++) {
        send(port, &parts[port]);
    }
    encode_event(&out, 0, 0, 60, 7, list, 0xF, 0, 32);
    expect("flagged fragments are allowed", emit(0, &out) == 0);
    expect("finish after flagged fragments", evb_model_finish() == 0);
    expect("FRAGS_FLAGGED of port 0 is 0", read_ok(0x408, 0));
    expect("FRAGS_FLAGGED of port 1 is 1", read_ok(0x418, 1));
    expect("FRAGS_FLAGGED of port 3 is 1", read_ok(0x438, 1));

    /* Truncation by declared length with a small share */
    restart();
    write_reg(0x20C, 1);
    build_full(parts, list, 70, 20);
    for (port = 0; port < NUM_PORTS; port++) {
        send(port, &parts[port]);
    }
    encode_event(&out, 2, 0, 70, 7, list, 0xF, 0, 1);
    expect("truncated event is allowed", emit(2, &out) == 0);
    expect("truncated event without its record is reported", evb_model_finish() != 0);

    restart();
    write_reg(0x20C, 1);
    for (port = 0; port < NUM_PORTS; port++) {
        send(port, &parts[port]);
    }
    emit(2, &out);
    expect("truncation record is allowed",
           evb_model_error_record(0x3, 70, (0xF << 16) | 7, 500) == 0);
    expect("finish with the truncation record", evb_model_finish() == 0);
    expect("TRUNCATED_FRAGS is 4", read_ok(0x598, 4));

    /* Timeout forwarded as a partial event */
    restart();
    write_reg(0x208, 600);
    build_full(parts, list, 80, 8);
    for (port = 0; port < NUM_PORTS - 1; port++) {
        send(port, &parts[port]);
    }
    list[3] = NULL;
    cycle += 700;
    encode_event(&out, 0, 0, 80, 7, list, 0xF, 1, 32);
    expect("partial event is allowed", emit(0, &out) == 0);
    expect("timeout record is allowed",
           evb_model_error_record((0x8 << 16) | 0x2, 80, (0x7 << 16) | 7, 900) == 0);
    send(3, &parts[3]);
    expect("finish with a late fragment after the timeout", evb_model_finish() == 0);
    {
        int value;
        int exact;

        evb_model_reg_expect(0x510, &value, &exact);
        expect("LATE_FRAGS of class 0 is exactly 1", exact && value == 1);
    }

    /* A partial event that leaves out a fragment that came long before its deadline */
    restart();
    write_reg(0x208, 5000);
    build_full(parts, list, 90, 8);
    for (port = 0; port < NUM_PORTS; port++) {
        send(port, &parts[port]);
    }
    list[3] = NULL;
    cycle += 6000;
    encode_event(&out, 2, 0, 90, 7, list, 0xF, 1, 32);
    emit(2, &out);
    evb_model_error_record((0x8 << 16) | 0x2, 90, (0x7 << 16) | 7, 6000);
    expect("partial event missing an early fragment is reported", evb_model_finish() != 0);
}

static void test_trigger(void)
{
    const fragment *list[NUM_PORTS];
    long long word;
    int port;

    restart();
    write_reg(0x104, 0);
    word = 100LL | (7LL << 32);
    evb_model_accept(word, cycle);
    evb_model_accept(word, cycle + 16);
    cycle += 40;
    build_full(parts, list, 100, 6);
    for (port = 0; port < NUM_PORTS; port++) {
        send(port, &parts[port]);
    }
    encode_event(&out, 0, 0, 100, 7, list, 0xF, 0, 32);
    expect("trigger-driven event is allowed", emit(0, &out) == 0);
    expect("rejection record is allowed", evb_model_error_record(0x5, 100, 7, 50) == 0);

    /* Orphan on port 1 */
    make_fragment(&extra, 1, 200, 3, 4, 1);
    send(1, &extra);
    expect("orphan record is allowed", evb_model_error_record(0x104 | 0x10, 200, 3, 60) == 0);
    expect("record time going back is reported", evb_model_error_record(0x5, 1, 1, 10) != 0);

    /* A fragment after the other ports joined its event is no orphan */
    restart();
    write_reg(0x104, 0);
    write_reg(0x208, 600);
    evb_model_accept(400LL | (7LL << 32), cycle);
    cycle += 20;
    build_full(parts, list, 400, 6);
    for (port = 0; port < NUM_PORTS - 1; port++) {
        send(port, &parts[port]);
    }
    cycle += 200;
    send(3, &parts[3]);
    expect("orphan record of a late header is taken",
           evb_model_error_record(0x304, 400, 7, (int)cycle) == 0);
    cycle += 600;
    list[3] = NULL;
    encode_event(&out, 0, 0, 400, 7, list, 0xF, 1, 32);
    emit(0, &out);
    evb_model_error_record((0x8 << 16) | 0x2, 400, (0x7 << 16) | 7, (int)cycle);
    expect("orphan record after its event opened is reported", evb_model_finish() != 0);
    restart();
    write_reg(0x104, 0);
    evb_model_accept(word, cycle);
    cycle += 40;
    expect("lossless accept with no event is reported at finish", evb_model_finish() != 0);

    restart();
    write_reg(0x104, 0);
    make_fragment(&extra, 1, 300, 3, 4, 1);
    send(1, &extra);
    expect("orphan without its record is reported at finish", evb_model_finish() != 0);
}

static void test_lossy(void)
{
    const fragment *list[NUM_PORTS];
    int value;
    int exact;
    int port;

    /* A lossy event may be refused whole */
    restart();
    write_reg(0x200, 0x14);
    build_full(parts, list, 500, 10);
    for (port = 0; port < NUM_PORTS; port++) {
        send(port, &parts[port]);
    }
    expect("refused lossy event is allowed at finish", evb_model_finish() == 0);
    expect("FRAGS_DROPPED of port 2 is 1", read_ok(0x424, 1));
    evb_model_reg_expect(0x50C, &value, &exact);
    expect("EVENTS_REFUSED of class 0 is 0 or 1",
           !exact && evb_model_check_read(0x50C, 1) == 0 && evb_model_check_read(0x50C, 0) == 0);
    expect("EVENTS_REFUSED of class 0 is not 2", evb_model_check_read(0x50C, 2) != 0);

    /* Part of a lossy event is never sent as complete */
    restart();
    write_reg(0x200, 0x14);
    build_full(parts, list, 501, 10);
    for (port = 0; port < NUM_PORTS; port++) {
        send(port, &parts[port]);
    }
    list[1] = NULL;
    encode_event(&out, 1, 0, 501, 7, list, 0xF, 0, 32);
    expect("lossy event without port 1 is reported", emit(1, &out) != 0);
}

/* Payload past the declared length is not stored, even inside the grant */
static void test_length_error(void)
{
    const fragment *list[NUM_PORTS];
    uint32_t index;
    int port;

    restart();
    build_full(parts, list, 650, 10);
    parts[1].words[parts[1].count - 1] = 0x11111111u;
    parts[1].words[parts[1].count] = 0x22222222u;
    parts[1].words[parts[1].count + 1] = 0x33333333u;
    parts[1].count += 2;
    parts[1].words[parts[1].count - 1] = evb_model_crc32_words(parts[1].words, parts[1].count - 1);
    for (port = 0; port < NUM_PORTS; port++) {
        send(port, &parts[port]);
    }
    encode_event(&out, 2, 0, 650, 7, list, 0xF, 0, 32);
    expect("late tlast stores the declared length only", emit(2, &out) == 0);
    expect("finish after a late tlast", evb_model_finish() == 0);
    expect("late tlast is flagged, not truncated", read_ok(0x418, 1) && read_ok(0x598, 0));

    /* Late tlast past a one-cell grant, declared length inside it */
    restart();
    write_reg(0x20C, 1);
    build_full(parts, list, 651, 10);
    parts[2].count -= 1;
    for (index = 0; index < 12; index++) {
        parts[2].words[parts[2].count++] = 0x5A000000u + index;
    }
    parts[2].count++;
    parts[2].words[parts[2].count - 1] = evb_model_crc32_words(parts[2].words, parts[2].count - 1);
    for (port = 0; port < NUM_PORTS; port++) {
        send(port, &parts[port]);
    }
    encode_event(&out, 3, 0, 651, 7, list, 0xF, 0, 1);
    expect("late tlast past the grant is not truncated", emit(3, &out) == 0);
    expect("truncation record without a declared overrun is reported",
           evb_model_error_record(0x3, 651, (0xF << 16) | 7, 500) != 0 ||
               evb_model_finish() != 0);

    restart();
    write_reg(0x20C, 1);
    for (port = 0; port < NUM_PORTS; port++) {
        send(port, &parts[port]);
    }
    emit(3, &out);
    expect("finish after a late tlast past the grant", evb_model_finish() == 0);
    expect("late tlast past the grant is flagged, not truncated",
           read_ok(0x428, 1) && read_ok(0x598, 0));
}

/* The repeat check compares with the previous fragment that joined an event */
static void test_previous_accepted(void)
{
    const fragment *list[NUM_PORTS];
    fragment orphan;
    int port;

    /* A second copy after an orphan joins the event that opens later */
    restart();
    write_reg(0x104, 0);
    build_full(parts, list, 300, 6);
    send(1, &parts[1]);
    cycle += 2000;
    expect("orphan record for the early copy is allowed",
           evb_model_error_record(0x104, 300, 7, (int)cycle) == 0);
    evb_model_accept(300LL | (7LL << 32), cycle);
    cycle += 40;
    for (port = 0; port < NUM_PORTS; port++) {
        send(port, &parts[port]);
    }
    encode_event(&out, 0, 0, 300, 7, list, 0xF, 0, 32);
    expect("copy after its orphan joins the event", emit(0, &out) == 0);
    expect("finish after the orphan and its copy", evb_model_finish() == 0);
    expect("FRAGS_ACCEPTED of port 1 is 1", read_ok(0x410, 1));
    expect("DUPLICATE_FRAGS of class 0 is 0", read_ok(0x518, 0));

    /* An orphan in between does not replace the previous accepted ID */
    restart();
    write_reg(0x104, 0);
    evb_model_accept(310LL | (7LL << 32), cycle);
    cycle += 40;
    build_full(parts, list, 310, 6);
    for (port = 0; port < NUM_PORTS; port++) {
        send(port, &parts[port]);
    }
    encode_event(&out, 2, 0, 310, 7, list, 0xF, 0, 32);
    emit(2, &out);
    make_fragment(&orphan, 0, 999, 7, 4, 5);
    send(0, &orphan);
    cycle += 2000;
    evb_model_error_record(0x004, 999, 7, (int)cycle);
    cycle += 500;
    send(0, &parts[0]);
    expect("finish after a repeat across an orphan", evb_model_finish() == 0);
    expect("repeat across an orphan is a duplicate", read_ok(0x518, 1));
    expect("repeat across an orphan is not late", read_ok(0x510, 0));
}

/* A port that the event's class does not expect is dropped after lookup */
static void test_unexpected_port(void)
{
    const fragment *list[NUM_PORTS];
    int port;

    restart();
    write_reg(0x204, 0x7);
    build_full(parts, list, 700, 8);
    send(3, &parts[3]);
    cycle += 200;
    for (port = 0; port < NUM_PORTS - 1; port++) {
        send(port, &parts[port]);
    }
    list[3] = NULL;
    encode_event(&out, 0, 0, 700, 7, list, 0x7, 0, 32);
    expect("event without the unexpected port is allowed", emit(0, &out) == 0);
    expect("finish after an unexpected port", evb_model_finish() == 0);
    expect("FRAGS_DROPPED of port 3 is exactly 1", read_ok(0x434, 1));
    expect("FRAGS_ACCEPTED of port 3 is 0", read_ok(0x430, 0));

    restart();
    write_reg(0x204, 0x7);
    send(3, &parts[3]);
    cycle += 200;
    for (port = 0; port < NUM_PORTS - 1; port++) {
        send(port, &parts[port]);
    }
    list[3] = &parts[3];
    encode_event(&out, 0, 0, 700, 7, list, 0x7, 0, 32);
    expect("event with a port its class does not expect is reported", emit(0, &out) != 0);
}

/* A load after the drain does not change which ports an earlier event expected */
static void test_unexpected_after_load(void)
{
    const fragment *list[NUM_PORTS];
    int bad = 0;

    restart();
    write_reg(0x104, 0);
    write_reg(0x204, 0x1);
    build_full(parts, list, 40, 6);
    list[1] = list[2] = list[3] = NULL;

    /* Write the new mask in the cycle of the accept, then send port 1 well before port 0 */
    bad |= evb_model_reg_write(0x204, 0x2, 0xF, 1, cycle) != 1;
    evb_model_accept(40LL | (7LL << 32), cycle);
    cycle += 30;
    send(1, &parts[1]);
    cycle += 200;
    send(0, &parts[0]);
    encode_event(&out, 0, 0, 40, 7, list, 0x1, 0, 32);
    bad |= emit(0, &out);
    evb_model_drained(cycle++);

    /* Send an event under the loaded mask, so the load is active at the finish */
    cycle += 20;
    evb_model_accept(42LL | (7LL << 32), cycle);
    cycle += 30;
    build_full(parts, list, 42, 6);
    list[0] = list[2] = list[3] = NULL;
    send(1, &parts[1]);
    encode_event(&out, 2, 0, 42, 7, list, 0x2, 0, 32);
    bad |= emit(2, &out);
    expect("event of the old mask is allowed after the write", bad == 0);
    expect("finish after a load that expects the dropped port", evb_model_finish() == 0);
    expect("FRAGS_DROPPED of port 1 is exactly 1", read_ok(0x414, 1));
    expect("FRAGS_ACCEPTED of port 1 is exactly 1", read_ok(0x410, 1));
    expect("LATE_FRAGS of class 0 is exactly 0", read_ok(0x510, 0));
    expect("LATE_FRAGS of 1 is reported", evb_model_check_read(0x510, 1) != 0);

    /* Send both ports together, so the drop may also be late at the close */
    restart();
    write_reg(0x104, 0);
    write_reg(0x204, 0x1);
    bad = evb_model_reg_write(0x204, 0x2, 0xF, 1, cycle) != 1;
    evb_model_accept(41LL | (7LL << 32), cycle);
    cycle += 30;
    build_full(parts, list, 41, 6);
    list[1] = list[2] = list[3] = NULL;
    evb_model_fragment_words(1, parts[1].words, parts[1].count, cycle,
                             cycle + parts[1].count - 1);
    send(0, &parts[0]);
    encode_event(&out, 1, 0, 41, 7, list, 0x1, 0, 32);
    bad |= emit(1, &out);
    evb_model_drained(cycle++);
    cycle += 20;
    evb_model_accept(42LL | (7LL << 32), cycle);
    cycle += 30;
    build_full(parts, list, 42, 6);
    list[0] = list[2] = list[3] = NULL;
    send(1, &parts[1]);
    encode_event(&out, 2, 0, 42, 7, list, 0x2, 0, 32);
    bad |= emit(2, &out);
    expect("event of the old mask is allowed with both ports together", bad == 0);
    expect("finish after both ports together", evb_model_finish() == 0);
    expect("FRAGS_DROPPED of port 1 is exactly 1 with both together", read_ok(0x414, 1));
    expect("LATE_FRAGS of 0 is allowed with both together", evb_model_check_read(0x510, 0) == 0);
}

/* The class field of a joining fragment is not used */
static void test_class_on_join(void)
{
    const fragment *list[NUM_PORTS];
    int port;

    restart();
    write_reg(0x22C, 1);
    build_full(parts, list, 800, 20);
    make_fragment(&parts[3], 1, 800, 7, 20, 3);
    for (port = 0; port < NUM_PORTS; port++) {
        send(port, &parts[port]);
    }
    encode_event(&out, 0, 0, 800, 7, list, 0xF, 0, 32);
    expect("fragment of another class joins under the event's share", emit(0, &out) == 0);
    expect("finish after a fragment of another class", evb_model_finish() == 0);
    expect("TRUNCATED_FRAGS is 0", read_ok(0x598, 0));
}

/* A valid hint is followed even to a disabled destination */
static void test_hint(void)
{
    const fragment *list[NUM_PORTS];
    int dest;

    for (dest = 0; dest < 3; dest += 2) {
        int port;
        int result;

        restart();
        write_reg(0x104, 0);
        write_reg(0x108, 0x1);
        write_reg(0x200, 0x11);
        evb_model_accept(900LL | (7LL << 32) | (2LL << 46) | (1LL << 48), cycle);
        cycle += 40;
        build_full(parts, list, 900, 6);
        for (port = 0; port < NUM_PORTS; port++) {
            send(port, &parts[port]);
        }
        encode_event(&out, dest, 0, 900, 7, list, 0xF, 0, 32);
        result = emit(dest, &out);
        if (dest == 2) {
            expect("event on its disabled hint destination is allowed", result == 0);
        } else {
            expect("event moved off its disabled hint destination is reported", result != 0);
        }
    }
}

static void test_unsupported_share(void)
{
    restart();
    write_reg(0x20C, 0);
    expect("FRAG_MAX_CELLS of 0 reads back", read_ok(0x20C, 0));
    expect("writing an unsupported share alone is no mismatch", evb_model_finish() == 0);
    make_fragment(&extra, 0, 950, 7, 4, 1);
    send(0, &extra);
    expect("traffic with an unsupported share is reported",
           strstr(evb_model_message(), "not supported") != NULL);
}

static void test_registers(void)
{
    int value;
    int exact;

    restart();
    expect("ID reads 0xEB0C0001", read_ok(0x000, (int)0xEB0C0001u));
    expect("unlisted address expects pslverr", evb_model_reg_expect(0x02C, &value, &exact) == 1);
    expect("MODE resets to data-driven", read_ok(0x104, 1));
    expect("FRAG_MAX_CELLS resets to 32 in the reduced build", read_ok(0x20C, 32));
    evb_model_reg_write(0x110, 0x12345, 0x1, 1, cycle++);
    expect("BCID_MAX takes the strobed byte", read_ok(0x110, (3563 & 0xF00) | 0x45));
    expect("statistics of a missing port read zero without error",
           evb_model_reg_expect(0x440, &value, &exact) == 0 && exact && value == 0);
    expect("ERR_POP reads zero", read_ok(0x028, 0));
    write_reg(0x210, 0x1FFFF);
    expect("RESERVED_CELLS keeps the full-build width", read_ok(0x210, 0xFFFF));
    write_reg(0x124, 0xFFFF);
    expect("HANDLES_XOFF keeps the full-build width", read_ok(0x124, 0x3FF));
    write_reg(0x12C, 0xFF);
    expect("CAM_XOFF keeps the full-build width", read_ok(0x12C, 0xF));
    evb_model_reg_write(0x104, 0, 0xF, 0, cycle++);
    expect("rejected write while drained is reported", evb_model_finish() != 0);
}

/* A shadowed write loads only in a drained cycle after it */
static void test_shadow_load(void)
{
    const fragment *list[NUM_PORTS];
    int port;

    restart();
    build_full(parts, list, 30, 6);
    expect("accepted shadowed write waits for a drained cycle",
           evb_model_reg_write(0x100, 0x7, 0xF, 1, cycle) == 1);
    for (port = 0; port < NUM_PORTS; port++) {
        send(port, &parts[port]);
    }
    encode_event(&out, 2, 0, 30, 7, list, 0xF, 0, 32);
    expect("traffic from the write cycle uses the old configuration", emit(2, &out) == 0);

    evb_model_drained(cycle);
    build_full(parts, list, 31, 6);
    for (port = 0; port < NUM_PORTS; port++) {
        send(port, &parts[port]);
    }
    list[3] = NULL;
    encode_event(&out, 3, 0, 31, 7, list, 0x7, 0, 32);
    expect("traffic from the drained cycle uses the new configuration", emit(3, &out) == 0);
    expect("finish after the loaded write", evb_model_finish() == 0);
    expect("FRAGS_DROPPED of port 3 is 1", read_ok(0x434, 1));
    expect("live write does not wait", evb_model_reg_write(0x010, 1, 0xF, 1, cycle++) == 0);

    evb_model_reg_write(0x104, 0, 0xF, 1, cycle);
    evb_model_drained(cycle);
    expect("drained cycle at the write is reported",
           strstr(evb_model_message(), "not after the shadowed write") != NULL);

    /* Pop the record of a timed-out event after a load that disables its missing port */
    restart();
    write_reg(0x208, 600);
    build_full(parts, list, 32, 6);
    for (port = 0; port < NUM_PORTS - 1; port++) {
        send(port, &parts[port]);
    }
    list[3] = NULL;
    cycle += 700;
    encode_event(&out, 0, 0, 32, 7, list, 0xF, 1, 32);
    expect("partial event before the load", emit(0, &out) == 0);
    write_reg(0x100, 0x7);
    build_full(parts, list, 33, 6);
    for (port = 0; port < NUM_PORTS - 1; port++) {
        send(port, &parts[port]);
    }
    list[3] = NULL;
    encode_event(&out, 1, 0, 33, 7, list, 0x7, 0, 32);
    expect("event after the load", emit(1, &out) == 0);
    expect("record popped after the load names the port missing at the open",
           evb_model_error_record((0x8 << 16) | 0x2, 32, (0x7 << 16) | 7, 900) == 0);
    expect("finish with the record popped after the load", evb_model_finish() == 0);
}

static uint32_t random_state = 0x2545F491u;

static uint32_t next_random(void)
{
    random_state ^= random_state << 13;
    random_state ^= random_state >> 17;
    random_state ^= random_state << 5;
    return random_state;
}

static uint32_t random_length(void)
{
    uint32_t pick = next_random() % 10;

    if (pick == 0) {
        return 0;
    }
    if (pick == 1) {
        return 4096;
    }
    if (pick == 2) {
        return 1 + next_random() % 16;
    }
    return next_random() % 700;
}

/* Send with the transfer of word 2 reported, as the testbench does */
static long long send_timed(int port, const fragment *in)
{
    long long word2 = cycle + 2;

    evb_model_fragment_header(port, word2);
    evb_model_fragment_words(port, in->words, in->count, cycle, cycle + in->count - 1);
    cycle += in->count + 2;
    return word2;
}

/* Two ports, one destination and one ID-ordered class, the other classes
 * without expected ports */
static void order_setup(int class_ctrl, int timeout)
{
    int cls;

    restart();
    write_reg(0x100, 0x3);
    write_reg(0x108, 0x1);
    write_reg(0x200, class_ctrl);
    write_reg(0x208, timeout);
    for (cls = 1; cls < 4; cls++) {
        write_reg(0x204 + 0x20 * cls, 0);
    }
}

static int stat_is(int addr, int want)
{
    int value;
    int exact;

    evb_model_reg_expect(addr, &value, &exact);
    return exact && value == want && evb_model_check_read(addr, want) == 0;
}

/* Event of ports 0 and 1, or of one port alone as a partial event */
static int emit_pair(uint32_t id, const fragment *port0, const fragment *port1, int partial)
{
    const fragment *list[NUM_PORTS] = {port0, port1, NULL, NULL};

    encode_event(&out, 0, 0, id, 7, list, 0x3, partial, 32);
    return emit(0, &out);
}

static int timeout_record(uint32_t id, uint32_t received, int forwarded)
{
    uint32_t missing = 0x3u & ~received;

    evb_model_record_cycle(cycle);
    return evb_model_error_record((int)((missing << 16) | (forwarded ? 2u : 1u)), (int)id,
                                  (int)((received << 16) | 7u), (int)cycle);
}

static fragment order_parts[2][20];
static fragment newest[2];

/* Port 0 opens event 100 and loses 10 to 17; port 1 sends them */
static void open_eight(void)
{
    uint32_t k;

    make_fragment(&newest[0], 0, 100, 7, 6, 1);
    make_fragment(&newest[1], 0, 100, 7, 6, 2);
    send_timed(0, &newest[0]);
    cycle += 40;
    for (k = 0; k < 8; k++) {
        make_fragment(&order_parts[1][k], 0, 10 + k, 7, 4, 20 + k);
        make_fragment(&order_parts[0][k], 0, 10 + k, 7, 4, 40 + k);
        send_timed(1, &order_parts[1][k]);
        cycle += 30;
    }
}

static void test_out_of_order(void)
{
    int bad = 0;
    uint32_t k;

    /* A lost fragment makes event 20 open after 21, and it leaves first */
    order_setup(0x17, 600);
    make_fragment(&newest[0], 0, 21, 7, 6, 1);
    make_fragment(&newest[1], 0, 21, 7, 6, 2);
    make_fragment(&extra, 0, 20, 7, 5, 3);
    send_timed(0, &newest[0]);
    cycle += 40;
    send_timed(1, &extra);
    cycle += 200;
    send_timed(1, &newest[1]);
    cycle += 700;
    bad |= emit_pair(20, NULL, &extra, 1);
    bad |= timeout_record(20, 0x2, 1);
    bad |= emit_pair(21, &newest[0], &newest[1], 0);
    expect("out-of-order open leaves in ID order", bad == 0);
    expect("finish after an out-of-order open", evb_model_finish() == 0);
    expect("OUT_OF_ORDER_OPENS is 1", stat_is(0x5A0, 1));
    expect("OUT_OF_ORDER_FULL is 0", stat_is(0x5A4, 0));
    expect("EVENTS_TIMED_OUT of class 0 is 1", stat_is(0x508, 1));

    /* The same fragments dropped as late are reported */
    order_setup(0x17, 600);
    send_timed(0, &newest[0]);
    cycle += 40;
    send_timed(1, &extra);
    cycle += 200;
    send_timed(1, &newest[1]);
    cycle += 700;
    bad = emit_pair(21, &newest[0], &newest[1], 0);
    expect("event 21 alone is allowed when it is sent", bad == 0);
    expect("event 20 dropped as late after 21 opened is reported", evb_model_finish() != 0);

    /* Event 20 after 21 on the destination breaks ID order */
    order_setup(0x17, 600);
    send_timed(0, &newest[0]);
    cycle += 40;
    send_timed(1, &extra);
    cycle += 200;
    send_timed(1, &newest[1]);
    cycle += 700;
    emit_pair(21, &newest[0], &newest[1], 0);
    expect("out-of-order open sent after the newer event is reported",
           emit_pair(20, NULL, &extra, 1) != 0);

    /* Steps of an eighth of the ID space towards the wrap open in order */
    {
        static const uint32_t ids[] = {0x40000000u, 0x60000000u, 0x80000000u, 0xA0000000u,
                                       0xC0000000u, 0xE0000000u, 0xFFFFFFFEu, 0xFFFFFFFFu,
                                       0u,          1u};
        size_t n;

        order_setup(0x17, 600);
        write_reg(REG_ID_WINDOW, WIDEST_WINDOW);
        bad = 0;
        for (n = 0; n < sizeof ids / sizeof ids[0]; n++) {
            make_fragment(&newest[0], 0, ids[n], 7, 3, 5);
            make_fragment(&newest[1], 0, ids[n], 7, 2, 6);
            send_timed(0, &newest[0]);
            send_timed(1, &newest[1]);
            bad |= emit_pair(ids[n], &newest[0], &newest[1], 0);
            cycle += 100;
        }
        expect("events across the wrap are allowed", bad == 0 && evb_model_finish() == 0);
        expect("OUT_OF_ORDER_OPENS is 0 across the wrap", stat_is(0x5A0, 0));

        /* The watermark after the steps is 0xE0000000, so 0xFFFFFFFE is not late */
        order_setup(0x17, 600);
        write_reg(REG_ID_WINDOW, WIDEST_WINDOW);
        for (n = 0; n < 6; n++) {
            make_fragment(&newest[0], 0, ids[n], 7, 3, 5);
            make_fragment(&newest[1], 0, ids[n], 7, 2, 6);
            send_timed(0, &newest[0]);
            send_timed(1, &newest[1]);
            emit_pair(ids[n], &newest[0], &newest[1], 0);
            cycle += 100;
        }
        make_fragment(&newest[0], 0, ids[6], 7, 3, 5);
        send_timed(0, &newest[0]);
        cycle += 100;
        expect("event 0xFFFFFFFE dropped after the steps is reported", evb_model_finish() != 0);
    }

    /* Lossless: eight places taken, the ninth header waits for the first to leave */
    order_setup(0x17, 600);
    open_eight();
    make_fragment(&order_parts[1][8], 0, 18, 7, 4, 28);
    evb_model_port_stall(1, cycle + 2 + 13, cycle + 900);
    send_timed(1, &order_parts[1][8]);
    cycle += 800;
    bad = 0;
    for (k = 0; k < 9; k++) {
        bad |= emit_pair(10 + k, NULL, &order_parts[1][k], 1);
        bad |= timeout_record(10 + k, 0x2, 1);
        cycle += 20;
    }
    send_timed(1, &newest[1]);
    bad |= emit_pair(100, &newest[0], &newest[1], 0);
    expect("lossless ninth open waits and leaves in order", bad == 0);
    expect("finish after a full lossless set", evb_model_finish() == 0);
    expect("OUT_OF_ORDER_OPENS is 9", stat_is(0x5A0, 9));
    expect("OUT_OF_ORDER_FULL of 0 is reported", evb_model_check_read(0x5A4, 0) != 0);
    expect("OUT_OF_ORDER_FULL of 3 retries is allowed", evb_model_check_read(0x5A4, 3) == 0);

    /* Lossless: a ninth open while eight are held is reported */
    order_setup(0x17, 600);
    open_eight();
    make_fragment(&order_parts[1][8], 0, 18, 7, 4, 28);
    send_timed(1, &order_parts[1][8]);
    cycle += 800;
    for (k = 0; k < 9; k++) {
        emit_pair(10 + k, NULL, &order_parts[1][k], 1);
        timeout_record(10 + k, 0x2, 1);
        cycle += 20;
    }
    send_timed(1, &newest[1]);
    emit_pair(100, &newest[0], &newest[1], 0);
    expect("ninth out-of-order open is reported", evb_model_finish() != 0);

    /* Lossless: an enabled lossless class keeps a place that class 0 cannot take */
    order_setup(0x17, 600);
    write_reg(0x224, 0x3);
    open_eight();
    cycle += 800;
    for (k = 0; k < 8; k++) {
        emit_pair(10 + k, NULL, &order_parts[1][k], 1);
        timeout_record(10 + k, 0x2, 1);
        cycle += 20;
    }
    send_timed(1, &newest[1]);
    emit_pair(100, &newest[0], &newest[1], 0);
    expect("eighth open into the place kept for class 1 is reported", evb_model_finish() != 0);

    /* Lossy: the ninth event is dropped whole, and the lost fragments come later */
    order_setup(0x06, 60000);
    open_eight();
    make_fragment(&order_parts[1][8], 0, 18, 7, 4, 28);
    make_fragment(&order_parts[0][8], 0, 18, 7, 4, 48);
    send_timed(1, &order_parts[1][8]);
    cycle += 200;
    bad = 0;
    for (k = 0; k < 9; k++) {
        send_timed(0, &order_parts[0][k]);
        cycle += 10;
    }
    for (k = 0; k < 8; k++) {
        bad |= emit_pair(10 + k, &order_parts[0][k], &order_parts[1][k], 0);
    }
    send_timed(1, &newest[1]);
    bad |= emit_pair(100, &newest[0], &newest[1], 0);
    expect("lossy ninth event dropped whole is allowed", bad == 0);
    expect("finish after a full lossy set", evb_model_finish() == 0);
    expect("OUT_OF_ORDER_OPENS is 8", stat_is(0x5A0, 8));
    expect("OUT_OF_ORDER_FULL is 1", stat_is(0x5A4, 1));
    expect("FRAGS_DROPPED of port 1 is 1", stat_is(0x414, 1));
    expect("EVENTS_SENT of class 0 is 9", stat_is(0x504, 9));

    /* Lossy: the ninth event opened while eight are held is reported */
    order_setup(0x06, 60000);
    open_eight();
    send_timed(1, &order_parts[1][8]);
    cycle += 200;
    for (k = 0; k < 8; k++) {
        send_timed(0, &order_parts[0][k]);
        cycle += 10;
    }
    for (k = 0; k < 8; k++) {
        emit_pair(10 + k, &order_parts[0][k], &order_parts[1][k], 0);
    }
    cycle += 60000;
    timeout_record(18, 0x2, 0);
    send_timed(1, &newest[1]);
    emit_pair(100, &newest[0], &newest[1], 0);
    expect("lossy ninth open while eight are held is reported", evb_model_finish() != 0);
}

/* One fragment of port 0 in an event of class 0, which expects port 0 alone */
static void fault_setup(uint32_t id, uint32_t length)
{
    restart();
    write_reg(0x204, 0x1);
    make_fragment(&parts[0], 0, id, 7, length, id);
    send(0, &parts[0]);
}

/* Encode the event of port 0 with its payload cut to whole cells, as a broken link leaves it */
static void encode_cut(uint32_t id, uint32_t cells)
{
    const fragment *list[NUM_PORTS] = {&extra, NULL, NULL, NULL};
    uint32_t length = (parts[0].words[2] >> 16) & 0x1FFF;

    extra = parts[0];
    extra.count = (int)(cells * 16 + 4);
    encode_event(&out, (int)(id % 4), 0, id, 7, list, 0x1, 0, 32);
    beat_of(&out, 1)[1] = (cells * 16) << 16 | length;
    beat_of(&out, 1)[2] &= ~(0x18u << 16);
    beat_of(&out, out.beats - 1)[1] = 0x01;
    reseal(&out);
}

/* IRQ_STATUS allows exactly these causes besides the error-queue ones */
static int irq_is(int causes)
{
    int bit;

    if (evb_model_check_read(0x00C, causes) != 0) {
        return 0;
    }
    for (bit = 0; bit < 7; bit++) {
        if (bit != 4 && bit != 5 && evb_model_check_read(0x00C, causes ^ (1 << bit)) == 0) {
            return 0;
        }
    }
    return 1;
}

static void test_memory_faults(void)
{
    const fragment *list[NUM_PORTS] = {&parts[0], NULL, NULL, NULL};

    /* A corrected error changes nothing but its counter and cause */
    fault_setup(300, 40);
    expect("corrected fault is taken", evb_model_memory_fault(1, 0, 300, 5, 0x10) == 0);
    encode_event(&out, 0, 0, 300, 7, list, 0x1, 0, 32);
    expect("event after a corrected error is allowed", emit(0, &out) == 0);
    expect("finish after a corrected error", evb_model_finish() == 0);
    expect("ECC_CORRECTED is 1", read_ok(0x580, 1));
    expect("ECC_UNCORRECTABLE is 0", read_ok(0x584, 0));
    expect("IRQ_STATUS has ECC_CORRECTED", irq_is(0x40));
    expect("fault for a fragment that was never sent is reported",
           evb_model_memory_fault(1, 1, 300, 0, 1) != 0);

    /* An uncorrectable data word is sent as read, with data_error */
    fault_setup(301, 40);
    evb_model_memory_fault(2, 0, 301, 3, 0x5);
    encode_event(&out, 1, 0, 301, 7, list, 0x1, 0, 32);
    expect("event with the word corrected is reported", emit(1, &out) != 0);
    fault_setup(301, 40);
    evb_model_memory_fault(2, 0, 301, 3, 0x5);
    beat_of(&out, 2)[3] ^= 0x5;
    reseal(&out);
    expect("event without data_error is reported", emit(1, &out) != 0);
    fault_setup(301, 40);
    evb_model_memory_fault(2, 0, 301, 3, 0x5);
    beat_of(&out, out.beats - 1)[1] |= 0x01;
    reseal(&out);
    expect("event with the word as read and data_error is allowed", emit(1, &out) == 0);
    expect("finish after an uncorrectable data word", evb_model_finish() == 0);
    expect("ECC_UNCORRECTABLE is 1", read_ok(0x584, 1));
    expect("IRQ_STATUS has ECC_UNCORRECTABLE", irq_is(0x02));

    /* A broken link ends the fragment at a cell before the cell it leads to */
    fault_setup(302, 128);
    evb_model_memory_fault(3, 0, 302, 1, 0x3);
    encode_cut(302, 6);
    expect("fragment cut past the broken link is reported", emit(2, &out) != 0);
    fault_setup(302, 128);
    evb_model_memory_fault(3, 0, 302, 1, 0x3);
    encode_event(&out, 2, 0, 302, 7, list, 0x1, 0, 32);
    beat_of(&out, 2 + 81 / 8)[81 % 8] ^= 0x100;
    beat_of(&out, out.beats - 1)[1] |= 0x01;
    reseal(&out);
    expect("whole fragment with other words past the broken link is allowed", emit(2, &out) == 0);
    fault_setup(302, 128);
    evb_model_memory_fault(3, 0, 302, 1, 0x3);
    encode_event(&out, 2, 0, 302, 7, list, 0x1, 0, 32);
    beat_of(&out, 2 + 60 / 8)[60 % 8] ^= 0x100;
    beat_of(&out, out.beats - 1)[1] |= 0x01;
    reseal(&out);
    expect("whole fragment with a wrong word before the broken link is reported",
           emit(2, &out) != 0);
    fault_setup(302, 128);
    evb_model_memory_fault(3, 0, 302, 1, 0x3);
    encode_cut(302, 4);
    expect("fragment cut at a cell before the broken link is allowed", emit(2, &out) == 0);
    expect("finish after a broken link", evb_model_finish() == 0);
    expect("LEAKED_CELLS of 1 is allowed", evb_model_check_read(0x58C, 1) == 0);
    expect("LEAKED_CELLS of 4 is allowed", evb_model_check_read(0x58C, 4) == 0);
    expect("LEAKED_CELLS of 0 is reported", evb_model_check_read(0x58C, 0) != 0);
    expect("LEAKED_CELLS of 5 is reported", evb_model_check_read(0x58C, 5) != 0);
    expect("IRQ_STATUS has ECC_UNCORRECTABLE and LEAK", irq_is(0x0A));
    evb_model_reg_write(0x00C, 0x0A, 0xF, 1, cycle);
    expect("IRQ_STATUS clears when written", irq_is(0));
}

/* Send one event of a class on every port and emit it, as the block would */
static int send_and_emit(int cls, int field_cls, uint32_t id, uint32_t length)
{
    const fragment *list[NUM_PORTS];
    int port;

    for (port = 0; port < NUM_PORTS; port++) {
        make_fragment(&parts[port], field_cls, id, 5, length + (uint32_t)port,
                      id * 16 + (uint32_t)port);
        list[port] = &parts[port];
        send(port, &parts[port]);
    }
    cycle += 40;
    encode_event(&out, (int)(id % 4), cls, id, 5, list, 0xF, 0, 32);
    return emit((int)(id % 4), &out);
}

/* Send one event of a class on every port without its output */
static void send_only(int cls, uint32_t id, uint32_t length)
{
    int port;

    for (port = 0; port < NUM_PORTS; port++) {
        make_fragment(&parts[port], cls, id, 5, length + (uint32_t)port, id * 16 + (uint32_t)port);
        send(port, &parts[port]);
    }
    cycle += 400;
}

/* IDs that come round again after the 2^32 IDs wrap, in steps of the widest window */
#define WRAP_STEPS 7

static void test_id_wrap(void)
{
    static const uint32_t steps[WRAP_STEPS] = {0x20000000u, 0x40000000u, 0x60000000u,
                                               0x80000000u, 0xA0000000u, 0xC0000000u,
                                               0xE0000000u};
    const uint32_t first = 0x123u;
    long long word;
    int bad;
    int k;

    /* The returning ID opens a new event and is checked in full */
    restart_wide();
    bad = send_and_emit(0, 0, first, 12);
    for (k = 0; k < WRAP_STEPS; k++) {
        bad |= send_and_emit(0, 0, first + steps[k], 6);
    }
    bad |= send_and_emit(0, 0, first, 20);
    expect("returning ID after the wrap is a new event", bad == 0);
    expect("finish after the wrap has no mismatch", evb_model_finish() == 0);
    expect("EVENTS_SENT of class 0 counts every step", read_ok(0x504, WRAP_STEPS + 2));
    expect("LATE_FRAGS of class 0 is 0 after the wrap", read_ok(0x510, 0));

    /* The same event with a changed payload is refused */
    restart_wide();
    bad = send_and_emit(0, 0, first, 12);
    for (k = 0; k < WRAP_STEPS; k++) {
        bad |= send_and_emit(0, 0, first + steps[k], 6);
    }
    send_only(0, first, 20);
    encode_event(&out, (int)(first % 4), 0, first, 5, (const fragment *const[]){
        &parts[0], &parts[1], &parts[2], &parts[3]}, 0xF, 0, 32);
    beat_of(&out, 2)[0] ^= 1;
    reseal(&out);
    expect("corrupted returning event is reported", emit((int)(first % 4), &out) != 0);

    /* Dropping the returning event as late is reported */
    restart_wide();
    bad = send_and_emit(0, 0, first, 12);
    for (k = 0; k < WRAP_STEPS; k++) {
        bad |= send_and_emit(0, 0, first + steps[k], 6);
    }
    send_only(0, first, 20);
    expect("returning ID dropped as late is reported", bad == 0 && evb_model_finish() != 0);

    /* An ID of an idle class returns with another class field */
    restart_wide();
    bad = send_and_emit(1, 1, first, 8);
    for (k = 0; k < WRAP_STEPS; k++) {
        bad |= send_and_emit(0, 0, first + steps[k], 6);
    }
    bad |= send_and_emit(0, 0, first, 10);
    expect("ID of an idle class returns in another class", bad == 0);
    expect("finish after the idle class has no mismatch", evb_model_finish() == 0);
    restart_wide();
    bad = send_and_emit(1, 1, first, 8);
    for (k = 0; k < WRAP_STEPS; k++) {
        bad |= send_and_emit(0, 0, first + steps[k], 6);
    }
    send_only(0, first, 10);
    expect("ID of an idle class dropped as late is reported",
           bad == 0 && evb_model_finish() != 0);

    /* A class's watermark comes round past the ID before another class reuses it */
    restart_wide();
    bad = 0;
    for (k = 0; k <= WRAP_STEPS; k++) {
        bad |= send_and_emit(1, 1, first + (k ? steps[k - 1] : 0), 6);
    }
    bad |= send_and_emit(1, 1, first + 0xF0000000u, 6);
    bad |= send_and_emit(1, 1, first + 1, 6);
    bad |= send_and_emit(0, 0, first, 10);
    expect("ID reused by another class after a watermark came round", bad == 0);
    expect("finish after the watermark came round has no mismatch", evb_model_finish() == 0);

    /* A recently closed event still makes its ID late, under its own class */
    restart_wide();
    bad = send_and_emit(1, 1, first, 8);
    bad |= send_and_emit(1, 1, first + 1, 8);
    make_fragment(&extra, 0, first, 5, 4, 3);
    send(0, &extra);
    cycle += 400;
    expect("late header of another class field is allowed", bad == 0 && evb_model_finish() == 0);
    expect("LATE_FRAGS of class 1 is 1", read_ok(0x530, 1));
    expect("LATE_FRAGS of class 0 is 0", read_ok(0x510, 0));
    expect("LATE_FRAGS of class 0 at 1 is reported", evb_model_check_read(0x510, 1) != 0);
    expect("FRAGS_DROPPED of port 0 is 1", read_ok(0x404, 1));

    /* The same late header sent as a new event is reported */
    restart_wide();
    bad = send_and_emit(1, 1, first, 8);
    bad |= send_and_emit(1, 1, first + 1, 8);
    make_fragment(&extra, 0, first, 5, 4, 3);
    send(0, &extra);
    cycle += 400;
    {
        const fragment *list[NUM_PORTS] = {&extra, NULL, NULL, NULL};

        encode_event(&out, (int)(first % 4), 0, first, 5, list, 0xF, 1, 32);
    }
    expect("late header sent again is reported", bad != 0 || emit((int)(first % 4), &out) != 0);

    /* Trigger-driven: the accept of a returning ID opens it */
    restart_wide();
    write_reg(0x104, 0);
    bad = 0;
    for (k = 0; k <= WRAP_STEPS + 1; k++) {
        uint32_t id = k == 0 || k == WRAP_STEPS + 1 ? first : first + steps[k - 1];

        word = (long long)id | (5LL << 32);
        evb_model_accept(word, cycle);
        cycle += 20;
        bad |= send_and_emit(0, 0, id, 4 + (uint32_t)k);
    }
    expect("accept of a returning ID opens its event", bad == 0 && evb_model_finish() == 0);
    expect("ACCEPTS_REJECTED of class 0 is 0 after the wrap", read_ok(0x51C, 0));
    restart_wide();
    write_reg(0x104, 0);
    bad = 0;
    for (k = 0; k <= WRAP_STEPS; k++) {
        uint32_t id = k == 0 ? first : first + steps[k - 1];

        word = (long long)id | (5LL << 32);
        evb_model_accept(word, cycle);
        cycle += 20;
        bad |= send_and_emit(0, 0, id, 4 + (uint32_t)k);
    }
    evb_model_accept((long long)first | (5LL << 32), cycle);
    cycle += 20;
    bad |= evb_model_error_record(0x5, (int)first, 5, (int)cycle) == 0;
    expect("rejection of a returning accept is reported", bad != 0 || evb_model_finish() != 0);

    /* An accept of an open or remembered event is rejected, whatever its class */
    restart_wide();
    write_reg(0x104, 0);
    evb_model_accept(0x300LL | (5LL << 32), cycle);
    cycle += 20;
    evb_model_accept(0x300LL | (5LL << 32) | (1LL << 44), cycle);
    cycle += 20;
    bad = send_and_emit(0, 0, 0x300, 4);
    evb_model_accept(0x300LL | (5LL << 32) | (2LL << 44), cycle);
    cycle += 20;
    bad |= evb_model_error_record(0x15, 0x300, 5, (int)cycle);
    bad |= evb_model_error_record(0x25, 0x300, 5, (int)cycle + 1);
    expect("accepts of an open and a remembered ID are rejected",
           bad == 0 && evb_model_finish() == 0);
    expect("ACCEPTS_REJECTED of class 1 is 1", read_ok(0x53C, 1));
    restart_wide();
    write_reg(0x104, 0);
    evb_model_accept(0x300LL | (5LL << 32), cycle);
    cycle += 20;
    evb_model_accept(0x300LL | (5LL << 32) | (1LL << 44), cycle);
    cycle += 20;
    bad = send_and_emit(0, 0, 0x300, 4);
    expect("accept of an open ID without its rejection is reported",
           bad == 0 && evb_model_finish() != 0);
}

/* Header ID window */

#define WINDOW 1000
#define WINDOW_TIMEOUT 600
#define RECORD_OUT_OF_WINDOW 6
#define REG_STATUS 0x008
#define STAT_OUT_OF_WINDOW 0x5A8

static fragment window_parts[NUM_PORTS];

/* Send the fragments of one event on the ports of a mask, with word 2 reported */
static void window_send(uint32_t id, uint32_t ports, int cls)
{
    int port;

    for (port = 0; port < NUM_PORTS; port++) {
        if ((ports >> port) & 1) {
            make_fragment(&window_parts[port], cls, id, 7, 4 + (uint32_t)port,
                          id * 16 + (uint32_t)port);
            send_timed(port, &window_parts[port]);
        }
    }
}

/* Emit the event of the ports of a mask, partial with its timeout record when
 * an expected port is missing */
static int window_emit(uint32_t id, uint32_t ports, uint32_t expected, int cls)
{
    const fragment *list[NUM_PORTS] = {NULL, NULL, NULL, NULL};
    int partial = (ports & expected) != expected;
    int bad;
    int port;

    for (port = 0; port < NUM_PORTS; port++) {
        if ((ports >> port) & 1) {
            list[port] = &window_parts[port];
        }
    }
    if (partial) {
        cycle += WINDOW_TIMEOUT + 100;
    }
    encode_event(&out, (int)(id % 4), cls, id, 7, list, expected, partial, 32);
    bad = emit((int)(id % 4), &out);
    if (partial) {
        evb_model_record_cycle(cycle);
        bad |= evb_model_error_record((int)(((expected & ~ports) << 16) | (uint32_t)(cls << 4) |
                                            2u),
                                      (int)id, (int)((ports << 16) | 7u), (int)cycle);
    }
    cycle += 50;
    return bad;
}

static int window_record(int port, int cls, uint32_t id)
{
    evb_model_record_cycle(cycle);
    return evb_model_error_record(RECORD_OUT_OF_WINDOW | (cls << 4) | (port << 8), (int)id, 7,
                                  (int)cycle);
}

/* Reset, set the window, and build a first event on every port */
static int window_start(uint32_t window, uint32_t first)
{
    restart();
    write_reg(REG_ID_WINDOW, (int)window);
    write_reg(0x208, WINDOW_TIMEOUT);
    window_send(first, 0xF, 0);
    cycle += 40;
    return window_emit(first, 0xF, 0xF, 0);
}

static int finish_clean(void)
{
    return evb_model_finish() == 0;
}

static void test_window_basic(void)
{
    const uint32_t first = 100;
    const uint32_t far = first + WINDOW + 50;
    int bad;

    /* A header more than ID_WINDOW ahead is dropped with a record */
    bad = window_start(WINDOW, first);
    window_send(far, 0x1, 0);
    bad |= window_record(0, 0, far);
    expect("out-of-window header with its record is allowed", bad == 0 && finish_clean());
    expect("OUT_OF_WINDOW_FRAGS is 1", stat_is(STAT_OUT_OF_WINDOW, 1));
    expect("FRAGS_DROPPED of port 0 is 1", stat_is(0x404, 1));
    expect("OUT_OF_WINDOW_FRAGS of 0 is reported", evb_model_check_read(STAT_OUT_OF_WINDOW, 0) != 0);
    window_start(WINDOW, first);
    window_send(far, 0x1, 0);
    expect("out-of-window header without its record is reported", evb_model_finish() != 0);

    /* The same ID from another port confirms the candidate and opens the event */
    bad = window_start(WINDOW, first);
    window_send(far, 0x1, 0);
    bad |= window_record(0, 0, far);
    window_send(far, 0xE, 0);
    bad |= window_emit(far, 0xE, 0xF, 0);
    expect("confirmed jump opens its event without the first port",
           bad == 0 && finish_clean());
    expect("OUT_OF_WINDOW_FRAGS is 1 after a confirmed jump", stat_is(STAT_OUT_OF_WINDOW, 1));
    expect("FRAGS_ACCEPTED of port 1 is 2", stat_is(0x410, 2));
    window_start(WINDOW, first);
    window_send(far, 0x1, 0);
    window_record(0, 0, far);
    window_send(far, 0x2, 0);
    expect("out-of-window record for the confirming header is reported",
           window_record(1, 0, far) != 0 || evb_model_finish() != 0);

    /* The same ID again from the same port does not confirm */
    bad = window_start(WINDOW, first);
    window_send(far, 0x1, 0);
    bad |= window_record(0, 0, far);
    window_send(far, 0x1, 0);
    bad |= window_record(0, 0, far);
    expect("repeated far header from one port is out of window twice",
           bad == 0 && finish_clean());
    expect("OUT_OF_WINDOW_FRAGS is 2", stat_is(STAT_OUT_OF_WINDOW, 2));
    window_start(WINDOW, first);
    window_send(far, 0x1, 0);
    window_record(0, 0, far);
    window_send(far, 0x1, 0);
    expect("repeated far header accepted from the same port is reported",
           evb_model_finish() != 0);

    /* A newer ID within the window of the candidate confirms it from another port */
    bad = window_start(WINDOW, first);
    window_send(far, 0x1, 0);
    bad |= window_record(0, 0, far);
    window_send(far + 5, 0x2, 0);
    window_send(far + 5, 0xD, 0);
    bad |= window_emit(far + 5, 0xF, 0xF, 0);
    expect("newer header within the window of the candidate confirms it",
           bad == 0 && finish_clean());
    window_start(WINDOW, first);
    window_send(far, 0x1, 0);
    window_record(0, 0, far);
    window_send(far + WINDOW + 5, 0x2, 0);
    expect("header beyond the window of the candidate without a record is reported",
           evb_model_finish() != 0);

    /* A class that expects one port confirms its own jump from that port */
    bad = window_start(WINDOW, first);
    write_reg(0x224, 0x1);
    window_send(far, 0x1, 1);
    bad |= window_record(0, 1, far);
    window_send(far + 1, 0x1, 1);
    bad |= window_emit(far + 1, 0x1, 0x1, 1);
    expect("single-port class confirms its own jump", bad == 0 && finish_clean());
    window_start(WINDOW, first);
    window_send(far, 0x1, 0);
    window_record(0, 0, far);
    window_send(far + 1, 0x1, 0);
    expect("own jump of a class of several ports without a record is reported",
           evb_model_finish() != 0);
}

static void test_window_edges(void)
{
    const uint32_t high = 0xFFFFFF00u;
    int bad;

    /* The window reaches across the 2^32 wrap */
    bad = window_start(WINDOW, high);
    window_send(high + 0x110, 0xF, 0);
    bad |= window_emit(high + 0x110, 0xF, 0xF, 0);
    window_send(high + 0x110 + WINDOW + 1, 0x4, 0);
    bad |= window_record(2, 0, high + 0x110 + WINDOW + 1);
    expect("window across the wrap takes the near ID and drops the far one",
           bad == 0 && finish_clean());
    window_start(WINDOW, high);
    window_send(high + 0x110, 0x1, 0);
    expect("near ID across the wrap with a record is reported",
           window_record(0, 0, high + 0x110) != 0 || evb_model_finish() != 0);

    /* Window of one ID */
    bad = window_start(1, 100);
    window_send(101, 0xF, 0);
    bad |= window_emit(101, 0xF, 0xF, 0);
    window_send(103, 0x1, 0);
    bad |= window_record(0, 0, 103);
    expect("window of 1 takes the next ID and drops a step of 2", bad == 0 && finish_clean());
    window_start(1, 100);
    window_send(103, 0x1, 0);
    expect("step of 2 without a record under a window of 1 is reported",
           evb_model_finish() != 0);

    /* Widest window, and the limit of 2^30 that no candidate passes */
    bad = window_start(WIDEST_WINDOW, 100);
    window_send(100 + WIDEST_WINDOW, 0xF, 0);
    bad |= window_emit(100 + WIDEST_WINDOW, 0xF, 0xF, 0);
    window_send(100 + 3 * WIDEST_WINDOW + 10, 0x1, 0);
    bad |= window_record(0, 0, 100 + 3 * WIDEST_WINDOW + 10);
    window_send(100 + 3 * WIDEST_WINDOW + 10, 0x2, 0);
    bad |= window_record(1, 0, 100 + 3 * WIDEST_WINDOW + 10);
    expect("widest window takes a step of 2^29 and drops two far headers",
           bad == 0 && finish_clean());
    expect("OUT_OF_WINDOW_FRAGS is 2 past 2^30", stat_is(STAT_OUT_OF_WINDOW, 2));
    window_start(WIDEST_WINDOW, 100);
    window_send(100 + WIDEST_WINDOW, 0x1, 0);
    window_send(100 + 3 * WIDEST_WINDOW + 10, 0x1, 0);
    window_record(0, 0, 100 + 3 * WIDEST_WINDOW + 10);
    window_send(100 + 3 * WIDEST_WINDOW + 10, 0x2, 0);
    expect("far header past 2^30 that confirms without a record is reported",
           evb_model_finish() != 0);

    /* Register range */
    restart();
    expect("ID_WINDOW resets to 65536", read_ok(REG_ID_WINDOW, 65536));
    write_reg(REG_ID_WINDOW, WIDEST_WINDOW);
    expect("ID_WINDOW of 2^29 is valid", evb_model_check_read(REG_STATUS, 0x1) == 0);
    write_reg(REG_ID_WINDOW, WIDEST_WINDOW + 1);
    expect("ID_WINDOW above 2^29 sets CFG_INVALID", evb_model_check_read(REG_STATUS, 0x3) == 0 &&
                                                       evb_model_check_read(REG_STATUS, 0x1) != 0);
    write_reg(REG_ID_WINDOW, 0);
    expect("ID_WINDOW of 0 sets CFG_INVALID", evb_model_check_read(REG_STATUS, 0x3) == 0);
    write_reg(REG_ID_WINDOW, -1);
    expect("ID_WINDOW keeps bits 30:0", read_ok(REG_ID_WINDOW, 0x7FFFFFFF));
}

static void test_window_start(void)
{
    long long word2;
    long long deadline;
    int bad;

    /* Two ports agree at the run start, and no header of the start is out of window */
    restart();
    write_reg(0x208, WINDOW_TIMEOUT);
    window_send(5000, 0x1, 0);
    cycle += 100;
    window_send(5000, 0xE, 0);
    bad = window_emit(5000, 0xF, 0xF, 0);
    expect("two ports agree at the run start", bad == 0 && finish_clean());
    restart();
    write_reg(0x208, WINDOW_TIMEOUT);
    window_send(5000, 0x1, 0);
    expect("out-of-window record for a header waiting for agreement is reported",
           window_record(0, 0, 5000) != 0 || evb_model_finish() != 0);

    /* The open waits for the agreeing header */
    restart();
    write_reg(0x208, WINDOW_TIMEOUT);
    window_send(5000, 0x1, 0);
    cycle += 300;
    word2 = cycle + 2;
    window_send(5000, 0x2, 0);
    deadline = evb_model_event_deadline(5000, 0);
    expect("event waits for the agreeing port before its timer starts",
           deadline == word2 + WINDOW_TIMEOUT);

    /* One expected port starts after ORPHAN_WAIT */
    restart();
    write_reg(REG_ID_WINDOW, WINDOW);
    write_reg(0x204, 0x1);
    write_reg(0x208, WINDOW_TIMEOUT);
    word2 = cycle + 2;
    evb_model_port_stall(0, word2 + 1, word2 + 1024);
    window_send(7000, 0x1, 0);
    deadline = evb_model_event_deadline(7000, 0);
    expect("one-port start opens no earlier than ORPHAN_WAIT after its header",
           deadline == word2 + 1024 + WINDOW_TIMEOUT);
    cycle += 1100;
    bad = window_emit(7000, 0x1, 0x1, 0);
    window_send(7000 + WINDOW + 10, 0x1, 0);
    bad |= window_record(0, 0, 7000 + WINDOW + 10);
    expect("one-port start sets the newest ID for the next header", bad == 0 && finish_clean());

    /* An accept of trigger-driven mode sets the newest ID */
    restart();
    write_reg(REG_ID_WINDOW, WINDOW);
    write_reg(0x104, 0);
    evb_model_accept(1000LL | (7LL << 32), cycle);
    cycle += 20;
    window_send(1000, 0xF, 0);
    bad = window_emit(1000, 0xF, 0xF, 0);
    write_reg(0x104, 1);
    window_send(1000 + WINDOW + 10, 0x1, 0);
    bad |= window_record(0, 0, 1000 + WINDOW + 10);
    expect("accept of trigger-driven mode sets the newest ID", bad == 0 && finish_clean());
    restart();
    write_reg(REG_ID_WINDOW, WINDOW);
    write_reg(0x104, 0);
    evb_model_accept(1000LL | (7LL << 32), cycle);
    cycle += 20;
    window_send(1000, 0xF, 0);
    window_emit(1000, 0xF, 0xF, 0);
    write_reg(0x104, 1);
    window_send(1000 + WINDOW + 10, 0x1, 0);
    expect("far header after an accept without a record is reported", evb_model_finish() != 0);

    /* An accept of data-driven mode moves nothing */
    restart();
    write_reg(REG_ID_WINDOW, WINDOW);
    evb_model_accept(1000LL | (7LL << 32), cycle);
    cycle += 20;
    window_send(1000 + WINDOW + 10, 0x1, 0);
    expect("accept of data-driven mode leaves the first header waiting",
           window_record(0, 0, 1000 + WINDOW + 10) != 0 || evb_model_finish() != 0);

    /* A far orphan of trigger-driven mode moves nothing */
    restart();
    write_reg(REG_ID_WINDOW, WINDOW);
    write_reg(0x104, 0);
    evb_model_accept(1000LL | (7LL << 32), cycle);
    cycle += 20;
    window_send(1000, 0xF, 0);
    bad = window_emit(1000, 0xF, 0xF, 0);
    window_send(1000 + 2 * WINDOW, 0x1, 0);
    cycle += 1100;
    evb_model_record_cycle(cycle);
    bad |= evb_model_error_record(0x4, 1000 + 2 * WINDOW, 7, (int)cycle);
    write_reg(0x104, 1);
    window_send(1000 + 2 * WINDOW + 1, 0x2, 0);
    bad |= window_record(1, 0, 1000 + 2 * WINDOW + 1);
    expect("far orphan of trigger-driven mode leaves the newest ID", bad == 0 && finish_clean());
    restart();
    write_reg(REG_ID_WINDOW, WINDOW);
    write_reg(0x104, 0);
    evb_model_accept(1000LL | (7LL << 32), cycle);
    cycle += 20;
    window_send(1000, 0xF, 0);
    window_emit(1000, 0xF, 0xF, 0);
    window_send(1000 + 2 * WINDOW, 0x1, 0);
    cycle += 1100;
    evb_model_record_cycle(cycle);
    evb_model_error_record(0x4, 1000 + 2 * WINDOW, 7, (int)cycle);
    write_reg(0x104, 1);
    window_send(1000 + 2 * WINDOW + 1, 0x2, 0);
    expect("header next to a far orphan taken as in window is reported",
           evb_model_finish() != 0);
}

/* A header of an open event joins it, so its port is not held until the timeout */
static int held_header_case(int held)
{
    const long long timeout = 5000;
    long long word2;
    int bad;

    restart();
    write_reg(0x208, (int)timeout);
    window_send(100, 0x3, 0);
    word2 = cycle + 2;
    make_fragment(&window_parts[2], 0, 100, 7, 6, 100 * 16 + 2);
    evb_model_fragment_header(2, word2);
    if (held) {
        evb_model_port_stall(2, word2 + 1, word2 + timeout + 50);
    }
    evb_model_fragment_words(2, window_parts[2].words, window_parts[2].count, cycle,
                             word2 + timeout + 100);
    cycle = word2 + timeout + 200;
    bad = window_emit(100, 0x3, 0xF, 0);
    return bad == 0 && finish_clean();
}

/* An accept that waits for admission opens its event after a header's orphan wait */
static void test_late_accept(void)
{
    int bad;

    expect("header of an open event that ends after the timeout is allowed",
           held_header_case(0));
    expect("header of an open event held until the timeout is reported", !held_header_case(1));

    restart();
    write_reg(0x104, 0);
    write_reg(0x208, WINDOW_TIMEOUT);
    evb_model_accept(400LL | (7LL << 32), cycle);
    window_send(400, 0x8, 0);
    cycle += 1100;
    evb_model_record_cycle(cycle);
    bad = evb_model_error_record(0x304, 400, 7, (int)cycle);
    window_send(400, 0x7, 0);
    bad |= window_emit(400, 0x7, 0xF, 0);
    expect("orphan of an accept that opened late, and its partial event, are allowed",
           bad == 0 && finish_clean());
    expect("ORPHAN_FRAGS of class 0 is 1", stat_is(0x514, 1));

    restart();
    write_reg(0x104, 0);
    write_reg(0x208, WINDOW_TIMEOUT);
    evb_model_accept(400LL | (7LL << 32), cycle);
    window_send(400, 0x7, 0);
    cycle += 200;
    window_send(400, 0x8, 0);
    evb_model_record_cycle(cycle);
    evb_model_error_record(0x304, 400, 7, (int)cycle);
    window_emit(400, 0x7, 0xF, 0);
    expect("orphan of a header after the event opened is reported", evb_model_finish() != 0);
}

/* Many events with link errors, repeats and truncation, all in order */
static void test_random(void)
{
    static fragment random_parts[NUM_PORTS];
    const fragment *list[NUM_PORTS];
    long long flagged[NUM_PORTS] = {0};
    long long repeats[NUM_PORTS] = {0};
    long long truncated = 0;
    int bad = 0;
    uint32_t id;
    int port;

    restart();
    for (id = 1000; id < 1300; id++) {
        int declared_truncation = 0;

        for (port = 0; port < NUM_PORTS; port++) {
            fragment *part = &random_parts[port];
            uint32_t length = random_length();
            uint32_t bcid = next_random() % 20 == 0 ? 9 : 7;
            uint32_t pick = next_random() % 20;
            uint32_t grant = (length + 15) / 16 > 32 ? 512 : (length + 15) / 16 * 16;

            make_fragment(part, 0, id, bcid, length, next_random());
            if (pick == 0) {
                part->words[part->count - 1] ^= 0x80000000u;
            } else if (pick == 1 && length < 2) {
                pick = 3;
            } else if (pick == 1) {
                part->count -= 2;
                part->words[part->count - 1] = evb_model_crc32_words(part->words, part->count - 1);
            } else if (pick == 2) {
                part->words[part->count - 1] = next_random();
                part->words[part->count] = next_random();
                part->words[part->count + 1] = next_random();
                part->count += 2;
                part->words[part->count - 1] = evb_model_crc32_words(part->words, part->count - 1);
            }
            if (pick <= 2 || bcid != 7) {
                flagged[port]++;
            }
            if (length > grant) {
                truncated++;
                declared_truncation = 1;
            }
            list[port] = part;
        }
        for (port = 0; port < NUM_PORTS; port++) {
            send(port, &random_parts[port]);
            if (next_random() % 30 == 0) {
                send(port, &random_parts[port]);
                repeats[port]++;
            }
        }
        encode_event(&out, (int)(id % 4), 0, id, 7, list, 0xF, 0, 32);
        bad |= emit((int)(id % 4), &out);
        if (declared_truncation) {
            bad |= evb_model_error_record(0x3, (int)id, (0xF << 16) | 7, (int)cycle);
        }
    }
    expect("300 random events are allowed", bad == 0);
    expect("finish after random events has no mismatch", evb_model_finish() == 0);
    for (port = 0; port < NUM_PORTS; port++) {
        char name[80];

        snprintf(name, sizeof name, "port %d counters match the stimulus", port);
        expect(name, read_ok(0x400 + 0x10 * port, 300) &&
                         read_ok(0x404 + 0x10 * port, (int)repeats[port]) &&
                         read_ok(0x408 + 0x10 * port, (int)flagged[port]) &&
                         read_ok(0x40C + 0x10 * port, 0));
    }
    expect("DUPLICATE_FRAGS counts the repeats",
           read_ok(0x518, (int)(repeats[0] + repeats[1] + repeats[2] + repeats[3])));
    expect("TRUNCATED_FRAGS counts the truncated fragments", read_ok(0x598, (int)truncated));
}

/* Monitoring copies */

#define REG_STATUS 0x008
#define REG_MON_CHARGED 0x040
#define REG_DEST_ENABLE 0x108
#define REG_MON_DEST 0x134
#define REG_MON_CELLS 0x138
#define REG_MON_QUANTUM 0x13C
#define REG_MON_COPIES 0x5C0
#define REG_MON_SKIPS_QUEUE 0x5C4
#define REG_MON_SKIPS_CHARGE 0x5C8
#define MONITOR_STRIDE 0x10

static event primary;

static int prescale_reg(int cls)
{
    return 0x218 + 0x20 * cls;
}

/* Send one event of a class on the given ports and encode its primary */
static void monitor_event(int cls, uint32_t id, uint32_t ports, int partial)
{
    const fragment *list[NUM_PORTS] = {NULL, NULL, NULL, NULL};
    int port;

    for (port = 0; port < NUM_PORTS; port++) {
        if ((ports >> port) & 1) {
            make_fragment(&parts[port], cls, id, 7, 12 + (uint32_t)port * 5,
                          id * 16 + (uint32_t)port);
            send(port, &parts[port]);
            list[port] = &parts[port];
        }
    }
    encode_event(&primary, (int)(id % 4), cls, id, 7, list, 0xF, partial, 32);
}

/* The copy of the encoded primary, or the primary with the monitored bit */
static void make_copy(event *to, const event *from)
{
    *to = *from;
    beat_of(to, 0)[0] |= 0x30u;
    reseal(to);
}

static void make_monitored(event *to, const event *from)
{
    *to = *from;
    beat_of(to, 0)[0] |= 0x20u;
    reseal(to);
}

static void monitor_setup(int mon_dest, int prescale0, int prescale1)
{
    restart();
    write_reg(REG_MON_DEST, mon_dest);
    write_reg(prescale_reg(0), prescale0);
    write_reg(prescale_reg(1), prescale1);
}

/* Forwarded timeout record of an event of four expected ports */
static int forward_record(int cls, uint32_t id, uint32_t received, int forwarded)
{
    uint32_t missing = 0xFu & ~received;

    evb_model_record_cycle(cycle);
    return evb_model_error_record((int)((missing << 16) | ((uint32_t)cls << 4) |
                                        (forwarded ? 2u : 1u)),
                                  (int)id, (int)((received << 16) | 7u), (int)cycle);
}

static int skips_are(int cls, int queue, int charge)
{
    int base = REG_MON_COPIES + MONITOR_STRIDE * cls;

    return evb_model_check_read(base + 4, queue) == 0 && evb_model_check_read(base + 8, charge) == 0;
}

static void test_monitor_registers(void)
{
    int value;
    int exact;

    restart();
    expect("MON_DEST resets to 0", read_ok(REG_MON_DEST, 0));
    expect("MON_CELLS resets to cells / 8", read_ok(REG_MON_CELLS, NUM_CELLS / 8));
    expect("MON_QUANTUM resets to 16384", read_ok(REG_MON_QUANTUM, 16384));
    expect("MON_PRESCALE of class 3 resets to 0", read_ok(prescale_reg(3), 0));
    expect("MON_CHARGED reads 0 while drained", read_ok(REG_MON_CHARGED, 0));
    expect("MON_COPIES of class 2 is 0", read_ok(REG_MON_COPIES + 2 * MONITOR_STRIDE, 0));
    expect("offset 0x5CC after the skip counters is not listed",
           evb_model_reg_expect(0x5CC, &value, &exact) == 1);
    write_reg(REG_MON_DEST, 7);
    expect("MON_DEST keeps bits 1:0", read_ok(REG_MON_DEST, 3));
    write_reg(REG_MON_CELLS, 0x1FFFF);
    expect("MON_CELLS keeps the full-build width", read_ok(REG_MON_CELLS, 0xFFFF));
    write_reg(prescale_reg(1), 0x12345);
    expect("MON_PRESCALE keeps bits 15:0", read_ok(prescale_reg(1), 0x2345));

    /* Validity of the monitoring settings */
    restart();
    write_reg(REG_MON_CELLS, NUM_CELLS);
    expect("MON_CELLS of every cell is valid", evb_model_check_read(REG_STATUS, 0x1) == 0);
    write_reg(REG_MON_CELLS, NUM_CELLS + 1);
    expect("MON_CELLS above the cells sets CFG_INVALID",
           evb_model_check_read(REG_STATUS, 0x3) == 0 && evb_model_check_read(REG_STATUS, 0x1));
    write_reg(REG_MON_CELLS, 16);
    write_reg(REG_DEST_ENABLE, 0x2);
    expect("a disabled MON_DEST without a prescale is valid",
           evb_model_check_read(REG_STATUS, 0x1) == 0);
    write_reg(prescale_reg(2), 4);
    expect("a prescale with MON_DEST disabled sets CFG_INVALID",
           evb_model_check_read(REG_STATUS, 0x3) == 0);
    write_reg(REG_MON_DEST, 1);
    expect("a prescale with MON_DEST enabled is valid", evb_model_check_read(REG_STATUS, 0x1) == 0);
    write_reg(REG_DEST_ENABLE, 0);
    expect("DEST_ENABLE zero enables destination 0 alone",
           evb_model_check_read(REG_STATUS, 0x3) == 0);
    write_reg(REG_MON_DEST, 0);
    expect("MON_DEST 0 with DEST_ENABLE zero is valid", evb_model_check_read(REG_STATUS, 0x1) == 0);

    /* MON_CHARGED is a range under traffic and at most MON_CELLS */
    restart();
    write_reg(REG_MON_CELLS, 40);
    monitor_event(0, 21, 0xF, 0);
    expect("MON_CHARGED within MON_CELLS is allowed under traffic",
           evb_model_check_read(REG_MON_CHARGED, 40) == 0);
    expect("MON_CHARGED above MON_CELLS is reported",
           evb_model_check_read(REG_MON_CHARGED, 41) != 0);
    emit(1, &primary);
    evb_model_finish();
    expect("MON_CHARGED is 0 after the drain", read_ok(REG_MON_CHARGED, 0));
    expect("MON_CHARGED of 1 after the drain is reported",
           evb_model_check_read(REG_MON_CHARGED, 1) != 0);
}

/* Class 0 chooses every event, class 1 every third; MON_DEST is 0 */
static int choice_traffic(int extra_copy, int drop_monitored)
{
    int bad = 0;
    uint32_t id;

    monitor_setup(0, 1, 3);
    for (id = 20; id < 26; id++) {
        monitor_event(0, id, 0xF, 0);
        if (id % 4 == 0) {
            make_monitored(&out, &primary);
            bad |= emit(0, drop_monitored ? &primary : &out);
        } else {
            make_copy(&copy, &primary);
            bad |= emit(0, &copy);
            bad |= emit((int)(id % 4), &primary);
        }
    }
    for (id = 41; id < 47; id++) {
        monitor_event(1, id, 0xF, 0);
        bad |= emit((int)(id % 4), &primary);
        if (id == 42 || (extra_copy && id != 44)) {
            make_copy(&copy, &primary);
            bad |= emit(0, &copy);
        }
    }
    return bad;
}

static void test_monitor_choice(void)
{
    int sent_class0 = 0x504;
    int sent_class1 = 0x524;

    expect("copies and monitored events of N = 1 and N = 3 are allowed", choice_traffic(0, 0) == 0);
    expect("finish after the chosen events", evb_model_finish() == 0);
    expect("EVENTS_SENT of class 0 leaves out the copies", stat_is(sent_class0, 6));
    expect("EVENTS_SENT of class 1 leaves out the copies", stat_is(sent_class1, 6));
    expect("MON_COPIES of class 0 is 4", stat_is(REG_MON_COPIES, 4));
    expect("MON_COPIES of class 1 is 1", stat_is(REG_MON_COPIES + MONITOR_STRIDE, 1));
    expect("MON_SKIPS_QUEUE of class 0 is 0", stat_is(REG_MON_SKIPS_QUEUE, 0));
    expect("MON_SKIPS_CHARGE of class 0 is 0", stat_is(REG_MON_SKIPS_CHARGE, 0));
    expect("one skip of class 1 for the queue is allowed", skips_are(1, 1, 0));
    expect("one skip of class 1 for the charge is allowed", skips_are(1, 0, 1));
    expect("two skips of class 1 are reported", !skips_are(1, 1, 1));
    expect("no skip of class 1 is reported", !skips_are(1, 0, 0));
    expect("a skip of class 0 is reported",
           evb_model_check_read(REG_MON_SKIPS_CHARGE, 1) != 0);
    expect("MON_COPIES of class 0 of 5 is reported", evb_model_check_read(REG_MON_COPIES, 5) != 0);

    expect("a primary of N = 1 on MON_DEST without the monitored bit is reported",
           choice_traffic(0, 1) != 0);
    choice_traffic(1, 0);
    expect("more copies than floor(6 / 3) chosen events are reported", evb_model_finish() != 0);

    /* A count at or above a newly loaded prescale chooses the next event */
    monitor_setup(0, 0, 3);
    monitor_event(1, 41, 0xF, 0);
    emit(1, &primary);
    monitor_event(1, 42, 0xF, 0);
    emit(2, &primary);
    write_reg(prescale_reg(1), 2);
    monitor_event(1, 43, 0xF, 0);
    emit(3, &primary);
    make_copy(&copy, &primary);
    expect("the event after a load below the count is chosen", emit(0, &copy) == 0);
    monitor_event(1, 45, 0xF, 0);
    emit(1, &primary);
    make_copy(&copy, &primary);
    emit(0, &copy);
    expect("a copy of the first event after a choice with N = 2 is reported",
           evb_model_finish() != 0);

    /* A run start clears the counts */
    monitor_setup(0, 0, 2);
    monitor_event(1, 41, 0xF, 0);
    emit(1, &primary);
    evb_model_reg_write(0x004, 1, 0xF, 1, cycle++);
    monitor_event(1, 42, 0xF, 0);
    emit(2, &primary);
    make_copy(&copy, &primary);
    emit(0, &copy);
    expect("a copy of the first event of a run with N = 2 is reported", evb_model_finish() != 0);

    /* With the prescale 0 a copy is never made */
    monitor_setup(0, 0, 0);
    monitor_event(0, 21, 0xF, 0);
    emit(1, &primary);
    make_copy(&copy, &primary);
    expect("a copy of a class with MON_PRESCALE 0 is reported", emit(0, &copy) != 0);
}

static void test_monitor_copy(void)
{
    /* A copy may leave before its primary */
    monitor_setup(0, 1, 0);
    monitor_event(0, 21, 0xF, 0);
    make_copy(&copy, &primary);
    expect("a copy before its primary is allowed", emit(0, &copy) == 0);
    expect("the primary after its copy is allowed", emit(1, &primary) == 0);
    expect("the primary sent again is reported", emit(1, &primary) != 0);
    monitor_setup(0, 1, 0);
    monitor_event(0, 21, 0xF, 0);
    make_copy(&copy, &primary);
    emit(0, &copy);
    expect("a copy whose primary never leaves is reported", evb_model_finish() != 0);

    /* The copy fixes the contents of its event */
    monitor_setup(0, 1, 0);
    monitor_event(0, 22, 0x7, 0);
    make_copy(&copy, &primary);
    emit(0, &copy);
    make_fragment(&parts[3], 0, 22, 7, 9, 99);
    send(3, &parts[3]);
    {
        const fragment *list[NUM_PORTS] = {&parts[0], &parts[1], &parts[2], &parts[3]};

        encode_event(&out, 2, 0, 22, 7, list, 0xF, 0, 32);
    }
    expect("a primary with more ports than its copy is reported", emit(2, &out) != 0);

    /* A partial event is copied as sent */
    monitor_setup(0, 1, 0);
    monitor_event(0, 23, 0x7, 1);
    expect("the timeout record of the partial event is allowed", forward_record(0, 23, 0x7, 1) == 0);
    make_copy(&copy, &primary);
    expect("the copy of a partial event is allowed", emit(0, &copy) == 0);
    expect("its partial primary is allowed", emit(3, &primary) == 0);
    expect("finish after a copied partial event", evb_model_finish() == 0);
    monitor_setup(0, 1, 0);
    monitor_event(0, 23, 0x7, 1);
    forward_record(0, 23, 0x7, 1);
    emit(3, &primary);
    make_copy(&copy, &primary);
    beat_of(&copy, 0)[4] = 0;
    beat_of(&copy, copy.beats - 1)[1] &= ~0x10u;
    reseal(&copy);
    expect("a copy that is not partial like its primary is reported", emit(0, &copy) != 0);

    /* Bytes, CRC and header bits of the copy */
    monitor_setup(0, 1, 0);
    monitor_event(0, 21, 0xF, 0);
    emit(1, &primary);
    make_copy(&copy, &primary);
    beat_of(&copy, 2)[1] ^= 0x100;
    reseal(&copy);
    expect("a copy with a wrong payload byte is reported", emit(0, &copy) != 0);
    monitor_setup(0, 1, 0);
    monitor_event(0, 21, 0xF, 0);
    emit(1, &primary);
    make_copy(&copy, &primary);
    beat_of(&copy, copy.beats - 1)[3] = beat_of(&primary, primary.beats - 1)[3];
    expect("a copy with the CRC of its primary is reported", emit(0, &copy) != 0);
    monitor_setup(0, 1, 0);
    monitor_event(0, 21, 0xF, 0);
    emit(1, &primary);
    make_copy(&copy, &primary);
    beat_of(&copy, 0)[0] &= ~0x20u;
    reseal(&copy);
    expect("a copy without the monitored bit is reported", emit(0, &copy) != 0);
    monitor_setup(0, 1, 0);
    monitor_event(0, 21, 0xF, 0);
    emit(1, &primary);
    make_copy(&copy, &primary);
    expect("a copy on a destination other than MON_DEST is reported", emit(2, &copy) != 0);
    monitor_setup(0, 1, 0);
    monitor_event(0, 21, 0xF, 0);
    emit(1, &primary);
    make_copy(&copy, &primary);
    beat_of(&copy, 0)[0] ^= 0x3u << 2;
    reseal(&copy);
    expect("a copy naming another destination than its primary is reported", emit(0, &copy) != 0);
    monitor_setup(0, 1, 0);
    monitor_event(0, 21, 0xF, 0);
    emit(1, &primary);
    make_copy(&copy, &primary);
    emit(0, &copy);
    expect("a second copy of one event is reported", emit(0, &copy) != 0);
    monitor_setup(0, 1, 0);
    monitor_event(0, 21, 0xF, 0);
    beat_of(&primary, 0)[0] |= 0x10u;
    reseal(&primary);
    expect("a copy on the destination of its primary is reported", emit(1, &primary) != 0);

    /* Monitored primaries */
    monitor_setup(0, 1, 0);
    monitor_event(0, 24, 0xF, 0);
    make_monitored(&out, &primary);
    expect("a monitored primary on MON_DEST is allowed", emit(0, &out) == 0);
    make_copy(&copy, &primary);
    expect("a copy of an event bound for MON_DEST is reported", emit(0, &copy) != 0);
    monitor_setup(0, 1, 0);
    monitor_event(0, 25, 0xF, 0);
    make_monitored(&out, &primary);
    expect("the monitored bit off MON_DEST is reported", emit(1, &out) != 0);

    /* A discarded event is never copied */
    monitor_setup(0, 1, 0);
    write_reg(0x200, 0x05);
    monitor_event(0, 21, 0x7, 0);
    expect("the discard record is allowed", forward_record(0, 21, 0x7, 0) == 0);
    make_copy(&copy, &primary);
    beat_of(&copy, 0)[4] = 0x10;
    reseal(&copy);
    expect("a copy of a discarded event is reported", emit(0, &copy) != 0);
    monitor_setup(0, 1, 0);
    write_reg(0x200, 0x05);
    monitor_event(0, 21, 0x7, 0);
    make_copy(&copy, &primary);
    emit(0, &copy);
    expect("a discard record after a copy is reported", forward_record(0, 21, 0x7, 0) != 0);
}

static void test_monitor_faults(void)
{
    event *error_copy = &out;

    /* A corrected data word counts once for each read */
    restart();
    monitor_setup(0, 1, 0);
    write_reg(0x204, 0x1);
    make_fragment(&parts[0], 0, 21, 7, 128, 21);
    send(0, &parts[0]);
    {
        const fragment *list[NUM_PORTS] = {&parts[0], NULL, NULL, NULL};

        encode_event(&primary, 1, 0, 21, 7, list, 0x1, 0, 32);
    }
    evb_model_memory_fault(1, 0, 21, 40, 0x4);
    emit(1, &primary);
    make_copy(&copy, &primary);
    emit(0, &copy);
    expect("finish after a corrected word in a copied event", evb_model_finish() == 0);
    expect("ECC_CORRECTED counts the primary and the copy", stat_is(0x580, 2));

    /* A corrected link adds the freeing after both, exact when the copy is last */
    monitor_setup(0, 1, 0);
    write_reg(0x204, 0x1);
    make_fragment(&parts[0], 0, 21, 7, 128, 21);
    send(0, &parts[0]);
    evb_model_memory_fault(4, 0, 21, 1, 0);
    emit(1, &primary);
    make_copy(&copy, &primary);
    emit(0, &copy);
    expect("finish after a corrected link in a copied event", evb_model_finish() == 0);
    expect("ECC_CORRECTED counts two reads and the freeing", stat_is(0x580, 3));
    monitor_setup(0, 1, 0);
    write_reg(0x204, 0x1);
    make_fragment(&parts[0], 0, 21, 7, 128, 21);
    send(0, &parts[0]);
    evb_model_memory_fault(4, 0, 21, 1, 0);
    emit(0, &copy);
    emit(1, &primary);
    evb_model_finish();
    expect("a copy that ended before its primary allows 2 link counts",
           evb_model_check_read(0x580, 2) == 0);
    expect("a copy that ended before its primary allows 3 link counts",
           evb_model_check_read(0x580, 3) == 0);
    expect("4 link counts are reported", evb_model_check_read(0x580, 4) != 0);

    /* An uncorrectable word shows in each event that read it */
    monitor_setup(0, 1, 0);
    write_reg(0x204, 0x1);
    make_fragment(&parts[0], 0, 21, 7, 128, 21);
    send(0, &parts[0]);
    evb_model_memory_fault(2, 0, 21, 10, 0x3);
    *error_copy = primary;
    beat_of(error_copy, 2 + 10 / 8)[10 % 8] ^= 0x3;
    beat_of(error_copy, error_copy->beats - 1)[1] |= 0x01;
    reseal(error_copy);
    make_copy(&copy, error_copy);
    expect("a copy of the word as read with data_error is allowed", emit(0, &copy) == 0);
    expect("a primary without the error it read is reported", emit(1, &primary) != 0);
    monitor_setup(0, 1, 0);
    write_reg(0x204, 0x1);
    make_fragment(&parts[0], 0, 21, 7, 128, 21);
    send(0, &parts[0]);
    evb_model_memory_fault(2, 0, 21, 10, 0x3);
    emit(0, &copy);
    emit(1, error_copy);
    expect("finish after an uncorrectable word in both reads", evb_model_finish() == 0);
    expect("ECC_UNCORRECTABLE counts both reads", stat_is(0x584, 2));

    /* A fault after the copy reaches only the primary */
    monitor_setup(0, 1, 0);
    write_reg(0x204, 0x1);
    make_fragment(&parts[0], 0, 21, 7, 128, 21);
    send(0, &parts[0]);
    make_copy(&copy, &primary);
    emit(0, &copy);
    expect("a fault between the copy and the primary is taken",
           evb_model_memory_fault(2, 0, 21, 10, 0x3) == 0);
    expect("the primary shows the error the copy did not meet", emit(1, error_copy) == 0);
    expect("finish after a fault between the two reads", evb_model_finish() == 0);
    expect("ECC_UNCORRECTABLE counts the one read", stat_is(0x584, 1));

    /* A broken link met by both reads leaks the cells behind it */
    monitor_setup(0, 1, 0);
    write_reg(0x204, 0x1);
    make_fragment(&parts[0], 0, 21, 7, 128, 21);
    send(0, &parts[0]);
    evb_model_memory_fault(3, 0, 21, 1, 0x3);
    *error_copy = primary;
    beat_of(error_copy, error_copy->beats - 1)[1] |= 0x01;
    reseal(error_copy);
    emit(1, error_copy);
    make_copy(&copy, error_copy);
    emit(0, &copy);
    expect("finish after a broken link in a copied event", evb_model_finish() == 0);
    expect("ECC_UNCORRECTABLE counts two reads and the freeing", stat_is(0x584, 3));
    expect("LEAKED_CELLS of the cut-off cell is allowed", evb_model_check_read(0x58C, 1) == 0);
    expect("LEAKED_CELLS of 0 is reported", evb_model_check_read(0x58C, 0) != 0);

    /* A link broken after both reads is met by the freeing alone, if at all */
    monitor_setup(0, 1, 0);
    write_reg(0x204, 0x1);
    make_fragment(&parts[0], 0, 21, 7, 128, 21);
    send(0, &parts[0]);
    emit(1, &primary);
    make_copy(&copy, &primary);
    emit(0, &copy);
    expect("a link fault after both reads is taken", evb_model_memory_fault(3, 0, 21, 1, 0x3) == 0);
    expect("finish after a link broken for the freeing", evb_model_finish() == 0);
    expect("LEAKED_CELLS of 0 is allowed", evb_model_check_read(0x58C, 0) == 0);
    expect("LEAKED_CELLS of the cut-off cell is allowed", evb_model_check_read(0x58C, 1) == 0);
    expect("ECC_UNCORRECTABLE of 0 or 1 is allowed",
           evb_model_check_read(0x584, 0) == 0 && evb_model_check_read(0x584, 1) == 0);
    monitor_setup(0, 0, 0);
    write_reg(0x204, 0x1);
    make_fragment(&parts[0], 0, 21, 7, 128, 21);
    send(0, &parts[0]);
    emit(1, &primary);
    expect("a fault after the only send is reported", evb_model_memory_fault(1, 0, 21, 5, 0x1) != 0);
}

/* Spy */

#define REG_IRQ_STATUS 0x00C
#define REG_IRQ_ENABLE 0x010
#define REG_SPY_CTRL 0x080
#define REG_SPY_MATCH 0x084
#define REG_SPY_STATUS 0x088
#define REG_SPY_CHARGED 0x08C
#define REG_SPY_EVENT_ID 0x090
#define REG_SPY_EVENT_INFO 0x094
#define REG_SPY_PORTS 0x098
#define REG_SPY_SELECT 0x09C
#define REG_SPY_FRAG_LEN 0x0A0
#define REG_SPY_FRAG_INFO 0x0A4
#define REG_SPY_WORD 0x0A8
#define REG_SPY_DATA 0x0AC
#define REG_SPY_CELLS 0x140
#define REG_SPY_MISSES 0x5AC
#define REG_CLASS0_CTRL 0x200
#define REG_CLASS0_EXPECTED 0x204
#define REG_CLASS0_FRAG_MAX 0x20C

/* A read that the model takes as not exact, and allows */
static int read_allowed(int addr, int data)
{
    int value;
    int exact;

    evb_model_reg_expect(addr, &value, &exact);
    return !exact && evb_model_check_read(addr, data) == 0;
}

static int read_reported(int addr, int data)
{
    return evb_model_check_read(addr, data) != 0;
}

static void test_spy_registers(void)
{
    int value;
    int exact;

    /* Reset values and read-back */
    restart();
    printf("test_model: spy registers\n");
    expect("SPY_CTRL resets to 0", read_ok(REG_SPY_CTRL, 0));
    expect("SPY_MATCH resets to 0", read_ok(REG_SPY_MATCH, 0));
    expect("SPY_STATUS is 0 before the spy is armed", read_ok(REG_SPY_STATUS, 0));
    expect("SPY_CHARGED is 0 before the spy is armed", read_ok(REG_SPY_CHARGED, 0));
    expect("SPY_EVENT_ID resets to 0", read_ok(REG_SPY_EVENT_ID, 0));
    expect("SPY_PORTS resets to 0", read_ok(REG_SPY_PORTS, 0));
    expect("SPY_WORD resets to 0", read_ok(REG_SPY_WORD, 0));
    expect("SPY_CELLS resets to cells / 8", read_ok(REG_SPY_CELLS, NUM_CELLS / 8));
    expect("SPY_FRAG_LEN with no event frozen ends with pslverr",
           evb_model_reg_expect(REG_SPY_FRAG_LEN, &value, &exact) == 1 && exact && value == 0);
    expect("SPY_DATA with no event frozen ends with pslverr",
           evb_model_reg_expect(REG_SPY_DATA, &value, &exact) == 1 && exact && value == 0);
    expect("SPY_SELECT is listed", evb_model_reg_expect(REG_SPY_SELECT, &value, &exact) == 0);
    expect("offset 0x0B0 after the spy is not listed",
           evb_model_reg_expect(0x0B0, &value, &exact) == 1);
    expect("SPY_MISSES is listed", evb_model_reg_expect(REG_SPY_MISSES, &value, &exact) == 0);

    /* Pulses read 0, and only an ARM write stores MODE */
    evb_model_reg_write(REG_SPY_CTRL, 0x27, 0xF, 1, cycle++);
    expect("SPY_CTRL keeps MODE of an ARM write", read_ok(REG_SPY_CTRL, 0x20));
    evb_model_reg_write(REG_SPY_CTRL, 0x12, 0xF, 1, cycle++);
    expect("SPY_CTRL keeps MODE on a write without ARM", read_ok(REG_SPY_CTRL, 0x20));
    evb_model_reg_write(REG_SPY_CTRL, 0x31, 0xE, 1, cycle++);
    expect("SPY_CTRL ignores a write without byte 0", read_ok(REG_SPY_CTRL, 0x20));
    evb_model_reg_write(REG_SPY_MATCH, (int)0xDEADBEEFu, 0xF, 1, cycle++);
    evb_model_reg_write(REG_SPY_MATCH, 0x12, 0x1, 1, cycle++);
    expect("SPY_MATCH takes all bits and the strobed byte", read_ok(REG_SPY_MATCH, (int)0xDEADBE12u));
    evb_model_reg_write(REG_SPY_SELECT, 0xFF, 0xF, 1, cycle++);
    expect("SPY_SELECT keeps bits 3:0", read_ok(REG_SPY_SELECT, 0xF));
    evb_model_reg_write(REG_SPY_WORD, 0x12345, 0xF, 1, cycle++);
    expect("SPY_WORD keeps bits 11:0", read_ok(REG_SPY_WORD, 0x345));
    evb_model_reg_write(REG_SPY_STATUS, 0xFF, 0xF, 1, cycle++);
    expect("a write to SPY_STATUS is ignored", evb_model_finish() == 0);
    evb_model_reg_write(REG_IRQ_ENABLE, 0x1FF, 0xF, 1, cycle++);
    expect("IRQ_ENABLE has eight causes", read_ok(REG_IRQ_ENABLE, 0xFF));
    evb_model_reg_write(REG_SPY_MATCH, 1, 0xF, 0, cycle++);
    expect("a spy write that returns pslverr is reported", evb_model_finish() != 0);
    restart();
    expect("SPY_FROZEN is clear before the spy is armed", read_reported(REG_IRQ_STATUS, 0x80));

    /* SPY_CELLS is shadowed and must lie within the buffer */
    restart();
    write_reg(REG_SPY_CELLS, 0x1FFFF);
    expect("SPY_CELLS keeps the full-build width", read_ok(REG_SPY_CELLS, 0xFFFF));
    expect("SPY_CELLS above the cells sets CFG_INVALID",
           evb_model_check_read(REG_STATUS, 0x3) == 0 && read_reported(REG_STATUS, 0x1));
    write_reg(REG_SPY_CELLS, NUM_CELLS);
    expect("SPY_CELLS of every cell is valid", evb_model_check_read(REG_STATUS, 0x1) == 0);

    /* Once armed, the state registers follow the freeze */
    restart();
    evb_model_reg_write(REG_SPY_CTRL, 0x01, 0xF, 1, cycle++);
    expect("SPY_STATUS ARMED and FROZEN are allowed", read_allowed(REG_SPY_STATUS, 0x3));
    expect("SPY_STATUS DATA_ERROR and LINK_ERROR are allowed", read_allowed(REG_SPY_STATUS, 0xC));
    expect("SPY_STATUS TIMEOUT is reported", read_reported(REG_SPY_STATUS, 0x10));
    expect("SPY_STATUS bit 5 is reported", read_reported(REG_SPY_STATUS, 0x20));
    expect("SPY_EVENT_INFO with every field is allowed",
           read_allowed(REG_SPY_EVENT_INFO, 0x1E330FFF));
    expect("SPY_EVENT_INFO with data_error is reported",
           read_reported(REG_SPY_EVENT_INFO, 0x01000000));
    expect("SPY_EVENT_INFO bit 15 is reported", read_reported(REG_SPY_EVENT_INFO, 0x8000));
    expect("SPY_PORTS within the expected ports is allowed", read_allowed(REG_SPY_PORTS, 0xF0003));
    expect("SPY_PORTS with a received port not expected is reported",
           read_reported(REG_SPY_PORTS, 0x30004));
    expect("SPY_PORTS with a port the build lacks is reported",
           read_reported(REG_SPY_PORTS, 0x100000));
    expect("SPY_FRAG_LEN of 32 stored of 40 is allowed", read_allowed(REG_SPY_FRAG_LEN, 0x200028));
    expect("SPY_FRAG_LEN with more stored than declared is reported",
           read_reported(REG_SPY_FRAG_LEN, 0x300028));
    expect("SPY_FRAG_LEN above 4096 words is reported", read_reported(REG_SPY_FRAG_LEN, 0x1001));
    expect("SPY_FRAG_INFO of 256 cells is allowed", read_allowed(REG_SPY_FRAG_INFO, (int)0x801F0FFFu));
    expect("SPY_FRAG_INFO of 257 cells is reported", read_reported(REG_SPY_FRAG_INFO, (int)0x80800000u));
    expect("SPY_FRAG_INFO bit 21 is reported", read_reported(REG_SPY_FRAG_INFO, 0x200000));
    expect("SPY_DATA may hold any word", read_allowed(REG_SPY_DATA, (int)0xFFFFFFFFu));
    expect("SPY_FROZEN may be set once armed", evb_model_check_read(REG_IRQ_STATUS, 0x80) == 0);
    expect("SPY_CHARGED is 0 while drained", read_ok(REG_SPY_CHARGED, 0));
    monitor_event(0, 40, 0xF, 0);
    expect("SPY_CHARGED up to SPY_CELLS is allowed under traffic",
           read_allowed(REG_SPY_CHARGED, NUM_CELLS / 8));
    expect("SPY_CHARGED above SPY_CELLS is reported",
           read_reported(REG_SPY_CHARGED, NUM_CELLS / 8 + 1));
    emit(0, &primary);

    /* A data read that ends without an error moves SPY_WORD */
    evb_model_reg_write(REG_SPY_WORD, 7, 0xF, 1, cycle++);
    evb_model_reg_read(REG_SPY_DATA, 0, 1);
    expect("SPY_WORD holds after a data read with pslverr", read_ok(REG_SPY_WORD, 7));
    evb_model_reg_read(REG_SPY_DATA, 0x1234, 0);
    evb_model_reg_expect(REG_SPY_WORD, &value, &exact);
    expect("SPY_WORD is not exact after a data read", !exact && value == 8);
    expect("SPY_WORD above 12 bits is reported", read_reported(REG_SPY_WORD, 0x1000));

    /* A miss needs an arming that can match */
    evb_model_finish();
    expect("SPY_MISSES of an armed spy is not exact", read_allowed(REG_SPY_MISSES, 3));
    restart();
    evb_model_reg_write(REG_SPY_CTRL, 0x31, 0xF, 1, cycle++);
    monitor_event(0, 41, 0xF, 0);
    emit(1, &primary);
    evb_model_finish();
    expect("SPY_MISSES is 0 with mode 3", read_ok(REG_SPY_MISSES, 0));
    evb_model_reg_write(REG_SPY_CTRL, 0x02, 0xF, 1, cycle++);
    evb_model_reg_write(REG_IRQ_STATUS, 0x80, 0xF, 1, cycle++);
    expect("SPY_FROZEN is clear after a disarm and a clear", read_reported(REG_IRQ_STATUS, 0x80));

    /* A frozen event is in flight */
    restart();
    evb_model_reg_write(REG_SPY_CTRL, 0x01, 0xF, 1, cycle++);
    evb_model_spy_frozen(1);
    evb_model_reg_write(0x104, 0, 0xF, 0, cycle++);
    evb_model_reg_write(0x004, 1, 0xF, 0, cycle++);
    evb_model_spy_frozen(0);
    expect("writes rejected while frozen are allowed", evb_model_finish() == 0);
    evb_model_reg_write(0x104, 1, 0xF, 1, cycle++);
    evb_model_drained(cycle++);
    expect("a write accepted after the release is allowed", evb_model_finish() == 0);
    evb_model_reg_write(0x104, 1, 0xF, 0, cycle++);
    expect("a write rejected once drained again is reported", evb_model_finish() != 0);
    restart();
    evb_model_spy_frozen(1);
    evb_model_reg_write(0x104, 0, 0xF, 1, cycle++);
    expect("a shadowed write accepted while frozen is reported", evb_model_finish() != 0);
    restart();
    evb_model_spy_frozen(1);
    evb_model_reg_write(0x004, 1, 0xF, 1, cycle++);
    expect("a run start accepted while frozen is reported", evb_model_finish() != 0);
    restart();
    evb_model_spy_frozen(1);
    evb_model_reg_write(REG_SPY_CTRL, 0x04, 0xF, 1, cycle++);
    evb_model_reg_write(REG_SPY_SELECT, 2, 0xF, 1, cycle++);
    expect("spy writes are taken while frozen", evb_model_finish() == 0);
    evb_model_reset();
    expect("reset clears the spy registers",
           read_ok(REG_SPY_SELECT, 0) && read_ok(REG_SPY_STATUS, 0) &&
               read_ok(REG_SPY_EVENT_INFO, 0));
}

/* Send one event on the ports of mask, of class 0 with BCID 7 */
static void spy_send(uint32_t id, uint32_t ports, uint32_t length, const fragment **list)
{
    int port;

    for (port = 0; port < NUM_PORTS; port++) {
        list[port] = NULL;
        if ((ports >> port) & 1) {
            make_fragment(&parts[port], 0, id, 7, length + (uint32_t)port,
                          id * 16 + (uint32_t)port);
            send(port, &parts[port]);
            list[port] = &parts[port];
        }
    }
}

/* The event answers agree with a hand-built fragment on one port */
static int spy_frag_is(uint32_t id, int port, const fragment *part, uint32_t stored,
                       uint32_t flags)
{
    uint32_t length = (part->words[2] >> 16) & 0x1FFF;
    int len_word;
    int info_word;
    uint32_t word;

    if (!evb_model_spy_frag((int)id, port, &len_word, &info_word)) {
        return 0;
    }
    if ((uint32_t)len_word != (length | stored << 16) ||
        (uint32_t)info_word != ((part->words[2] & 0xFFF) | flags << 16 | ((stored + 15) / 16) << 23)) {
        return 0;
    }
    for (word = 0; word < stored; word++) {
        int value;
        int fault;

        if (!evb_model_spy_word((int)id, port, (int)word, &value, &fault) || fault ||
            (uint32_t)value != part->words[3 + word]) {
            return 0;
        }
    }
    return 1;
}

static int spy_event_is(uint32_t id, uint32_t info, uint32_t ports)
{
    int got_info;
    int got_ports;

    return evb_model_spy_event((int)id, &got_info, &got_ports) && (uint32_t)got_info == info &&
           (uint32_t)got_ports == ports;
}

static void test_spy_events(void)
{
    const fragment *list[NUM_PORTS];
    int value;
    int fault;
    int len_word;
    int info_word;
    uint32_t id;
    int good;

    /* An event answers before and after its primary is sent */
    restart();
    printf("test_model: spy events\n");
    spy_send(500, 0xF, 40, list);
    expect("a held event answers", spy_event_is(500, 7, 0xF000F));
    expect("a held fragment answers with its words", spy_frag_is(500, 1, &parts[1], 41, 0));
    encode_event(&out, 0, 0, 500, 7, list, 0xF, 0, 32);
    expect("the event is sent", emit(0, &out) == 0);
    expect("a sent event answers", spy_event_is(500, 7, 0xF000F));
    expect("a sent fragment answers with its words", spy_frag_is(500, 3, &parts[3], 43, 0));
    expect("a word past the stored words has no answer",
           !evb_model_spy_word(500, 3, 43, &value, &fault) && value == 0 && fault == 0);
    expect("an unknown event has no answer", !evb_model_spy_event(501, &value, &fault));
    expect("mode 0 matches the ID", evb_model_spy_match(0, 500, 500));
    expect("mode 0 with another ID does not match", !evb_model_spy_match(0, 501, 500));
    expect("mode 1 matches the class", evb_model_spy_match(1, 4, 500));
    expect("mode 1 with another class does not match", !evb_model_spy_match(1, 1, 500));
    expect("mode 2 matches the destination", evb_model_spy_match(2, 0, 500));
    expect("mode 2 with another destination does not match", !evb_model_spy_match(2, 2, 500));
    expect("mode 3 matches nothing", !evb_model_spy_match(3, 0, 500));
    expect("an unknown event matches nothing", !evb_model_spy_match(0, 777, 777));

    /* Ports without a fragment, flags and the event status */
    restart();
    write_reg(REG_CLASS0_FRAG_MAX, 2);
    make_fragment(&parts[0], 0, 600, 7, 20, 1);
    make_fragment(&parts[2], 0, 600, 9, 40, 2);
    parts[2].words[parts[2].count - 1] ^= 1;
    send(0, &parts[0]);
    send(2, &parts[2]);
    expect("a held partial event shows its flags and ports",
           spy_event_is(600, 7 | 0x1Eu << 24, 0xF0005));
    expect("a port without a fragment has no answer",
           !evb_model_spy_frag(600, 1, &len_word, &info_word) && len_word == 0 &&
               info_word == 0);
    expect("a word of a port without a fragment has no answer",
           !evb_model_spy_word(600, 1, 0, &value, &fault));
    expect("a truncated fragment answers with its grant",
           spy_frag_is(600, 2, &parts[2], 32, 0x13));
    expect("a fragment within its grant answers whole", spy_frag_is(600, 0, &parts[0], 20, 0));

    /* The retention window holds the last 256 primaries */
    restart();
    write_reg(REG_CLASS0_EXPECTED, 0x1);
    good = 1;
    for (id = 1000; id < 1257; id++) {
        spy_send(id, 0x1, 3, list);
        encode_event(&out, (int)(id % 4), 0, id, 7, list, 0x1, 0, 32);
        good &= emit((int)(id % 4), &out) == 0;
    }
    expect("257 events are sent", good);
    expect("the 257th newest primary is forgotten", !evb_model_spy_event(1000, &value, &fault));
    expect("the 256th newest primary is kept", spy_event_is(1001, 7 | 1u << 20, 0x10001));
    expect("the newest primary is kept", spy_event_is(1256, 7, 0x10001));

    /* The newest event of an ID wins */
    evb_model_finish();
    write_reg(0x004, 1);
    make_fragment(&parts[0], 0, 1001, 9, 6, 77);
    send(0, &parts[0]);
    expect("a held event of a new run hides the sent one", spy_event_is(1001, 9 | 1u << 20, 0x10001));
    expect("the held event's words answer", spy_frag_is(1001, 0, &parts[0], 6, 0));
    list[0] = &parts[0];
    encode_event(&out, 1, 0, 1001, 9, list, 0x1, 0, 32);
    expect("the new event is sent", emit(1, &out) == 0);
    expect("the newest sent event of the ID answers", spy_frag_is(1001, 0, &parts[0], 6, 0));
    evb_model_reset();
    expect("reset forgets the sent events", !evb_model_spy_event(1256, &value, &fault));

    /* A least-loaded destination is known once the event has been sent */
    restart();
    write_reg(REG_CLASS0_CTRL, 0x19);
    spy_send(700, 0xF, 4, list);
    expect("a held least-loaded event shows destination 0", spy_event_is(700, 7, 0xF000F));
    expect("mode 2 allows any enabled destination before the send",
           evb_model_spy_match(2, 3, 700) && evb_model_spy_match(2, 1, 700));
    encode_event(&out, 3, 0, 700, 7, list, 0xF, 0, 32);
    expect("the least-loaded event is sent", emit(3, &out) == 0);
    expect("a sent least-loaded event shows its destination", spy_event_is(700, 7 | 3u << 20, 0xF000F));
    expect("mode 2 then needs that destination",
           evb_model_spy_match(2, 3, 700) && !evb_model_spy_match(2, 1, 700));
}

static void test_spy_faults(void)
{
    const fragment *list[NUM_PORTS] = {&parts[0], NULL, NULL, NULL};
    int value;
    int fault;
    int ok;

    /* An uncorrectable data word marks its cell */
    fault_setup(800, 160);
    printf("test_model: spy faults\n");
    evb_model_memory_fault(2, 0, 800, 20, 0x5);
    ok = evb_model_spy_word(800, 0, 20, &value, &fault) && fault == 1 &&
         (uint32_t)value == (parts[0].words[3 + 20] ^ 0x5);
    expect("the faulted word reads as stored, fault 1", ok);
    ok = evb_model_spy_word(800, 0, 31, &value, &fault) && fault == 1 &&
         (uint32_t)value == parts[0].words[3 + 31];
    expect("another word of the cell has fault 1 and its own value", ok);
    ok = evb_model_spy_word(800, 0, 15, &value, &fault) && fault == 0 &&
         evb_model_spy_word(800, 0, 32, &value, &fault) && fault == 0;
    expect("words of the cells around it are exact", ok);
    encode_event(&out, 0, 0, 800, 7, list, 0x1, 0, 32);
    beat_of(&out, 2 + 20 / 8)[20 % 8] ^= 0x5;
    beat_of(&out, out.beats - 1)[1] |= 0x01;
    reseal(&out);
    expect("the faulted event is sent", emit(0, &out) == 0);
    ok = evb_model_spy_word(800, 0, 20, &value, &fault) && fault == 1 &&
         (uint32_t)value == (parts[0].words[3 + 20] ^ 0x5);
    expect("the sent event keeps the fault", ok);
    expect("finish after the spy read a faulted event", evb_model_finish() == 0);
    expect("ECC_UNCORRECTABLE is not exact after the spy read a fault", read_allowed(0x584, 4));

    /* A broken link cuts off the later cells of its chain */
    fault_setup(801, 160);
    evb_model_memory_fault(3, 0, 801, 1, 0x3);
    ok = evb_model_spy_word(801, 0, 5 * 16, &value, &fault) && fault == 2 && value == 0 &&
         evb_model_spy_word(801, 0, 9 * 16 + 15, &value, &fault) && fault == 2;
    expect("words of cells 5 and 9 behind the link have fault 2", ok);
    ok = evb_model_spy_word(801, 0, 1 * 16 + 3, &value, &fault) && fault == 0 &&
         evb_model_spy_word(801, 0, 3 * 16, &value, &fault) && fault == 0 &&
         evb_model_spy_word(801, 0, 4 * 16, &value, &fault) && fault == 0 &&
         evb_model_spy_word(801, 0, 6 * 16, &value, &fault) && fault == 0 &&
         (uint32_t)value == parts[0].words[3 + 6 * 16];
    expect("the linked cell and other chains are exact", ok);
    ok = !evb_model_spy_word(801, 0, 160, &value, &fault) && fault == 0;
    expect("a word past the fragment has no answer", ok);

    /* A corrected error leaves every word exact */
    fault_setup(802, 40);
    evb_model_memory_fault(1, 0, 802, 3, 0x10);
    ok = evb_model_spy_word(802, 0, 3, &value, &fault) && fault == 0 &&
         (uint32_t)value == parts[0].words[3 + 3];
    expect("a corrected word is exact", ok);
}

/* Freeze one event of port 0 and send its primary */
static void held_setup(uint32_t id, uint32_t length)
{
    const fragment *list[NUM_PORTS] = {&parts[0], NULL, NULL, NULL};

    fault_setup(id, length);
    write_reg(REG_SPY_MATCH, (int)id);
    write_reg(REG_SPY_CTRL, 0x1);
    evb_model_spy_frozen(1);
    encode_event(&out, (int)(id % 4), 0, id, 7, list, 0x1, 0, 32);
    emit((int)(id % 4), &out);
}

/* Read words of port 0 through SPY_DATA, each with the outcome the model gives */
static void held_read(uint32_t id, uint32_t first, uint32_t count)
{
    uint32_t word;

    write_reg(REG_SPY_WORD, (int)first);
    for (word = first; word < first + count; word++) {
        int value;
        int fault;
        int known = evb_model_spy_word((int)id, 0, (int)word, &value, &fault);

        if (!known || fault == 2) {
            evb_model_reg_read(REG_SPY_DATA, 0, 1);
            write_reg(REG_SPY_WORD, (int)word + 1);
        } else {
            evb_model_reg_read(REG_SPY_DATA, value, 0);
        }
    }
}

/* Release the freeze and drain */
static int held_release(void)
{
    write_reg(REG_SPY_CTRL, 0x4);
    evb_model_spy_frozen(0);
    return evb_model_finish();
}

/* A counter allows exactly lo to hi */
static int range_is(int addr, int lo, int hi)
{
    return read_allowed(addr, lo) && read_allowed(addr, hi) && read_reported(addr, hi + 1) &&
           (lo == 0 || read_reported(addr, lo - 1));
}

static void test_spy_held_faults(void)
{
    int value;
    int fault;
    int ok;

    /* A lost link and a data word of the frozen event after its send */
    held_setup(812, 256);
    printf("test_model: spy faults after the send\n");
    expect("a link fault after the send is taken while frozen",
           evb_model_memory_fault(3, 0, 812, 9, 0x3) == 0);
    expect("a data fault in the same fragment is taken",
           evb_model_memory_fault(2, 0, 812, 166, 0x10001) == 0);
    ok = evb_model_spy_word(812, 0, 166, &value, &fault) && fault == 1 &&
         (uint32_t)value == (parts[0].words[3 + 166] ^ 0x10001) &&
         evb_model_spy_word(812, 0, 160, &value, &fault) && fault == 1 &&
         (uint32_t)value == parts[0].words[3 + 160];
    expect("the data fault marks its cell", ok);
    ok = evb_model_spy_word(812, 0, 208, &value, &fault) && fault == 2 && value == 0 &&
         evb_model_spy_word(812, 0, 223, &value, &fault) && fault == 2;
    expect("cell 13 behind the link has fault 2", ok);
    ok = evb_model_spy_word(812, 0, 159, &value, &fault) && fault == 0 &&
         evb_model_spy_word(812, 0, 224, &value, &fault) && fault == 0 &&
         (uint32_t)value == parts[0].words[3 + 224];
    expect("the linked cell and the cells after it are exact", ok);
    evb_model_reg_read(REG_SPY_EVENT_ID, 812, 0);
    held_read(812, 0, 256);
    expect("finish after the release", held_release() == 0);
    expect("the ECC and leak causes are set", evb_model_check_read(0x00C, 0x0A) == 0);
    write_reg(REG_IRQ_STATUS, 0x02);
    expect("a later finish raises no cause again", evb_model_finish() == 0 && irq_is(0x08));
    expect("ECC_UNCORRECTABLE is 3 to 65, one for each access of the chain, and the freeing",
           range_is(0x584, 3, 65));
    expect("LEAKED_CELLS counts cell 13", read_ok(0x58C, 1));

    /* Without reads the link counts once, in the freeing */
    held_setup(816, 256);
    evb_model_memory_fault(3, 0, 816, 9, 0x3);
    evb_model_memory_fault(2, 0, 816, 166, 0x3);
    expect("finish without spy reads", held_release() == 0);
    expect("ECC_UNCORRECTABLE counts the freeing of the link", read_ok(0x584, 1));
    expect("LEAKED_CELLS counts cell 13 without reads", read_ok(0x58C, 1));
    expect("LEAKED_CELLS of 0 is reported", read_reported(0x58C, 0));
    expect("exactly the ECC and leak causes are set", irq_is(0x0A));

    /* A corrected link, and a lost link that is never used */
    held_setup(820, 128);
    evb_model_memory_fault(4, 0, 820, 1, 0x1);
    evb_model_memory_fault(3, 0, 820, 6, 0x3);
    held_read(820, 0, 128);
    expect("finish with links of no effect", held_release() == 0);
    expect("ECC_CORRECTED is 2 to 33, the spy and the freeing", range_is(0x580, 2, 33));
    expect("the link of the last cell of its chain counts nothing", read_ok(0x584, 0));
    expect("nothing leaks", read_ok(0x58C, 0));

    /* A fault reported after the spy began reading may meet a cell it holds */
    held_setup(824, 64);
    held_read(824, 0, 1);
    evb_model_memory_fault(2, 0, 824, 20, 0x5);
    held_read(824, 16, 16);
    expect("finish after a late data fault", held_release() == 0);
    expect("ECC_UNCORRECTABLE is 0 to 16", range_is(0x584, 0, 16));
    expect("its cause is not exact",
           evb_model_check_read(0x00C, 0x02) == 0 && evb_model_check_read(0x00C, 0) == 0 &&
               evb_model_check_read(0x00C, 0x08) != 0);

    /* Faults that no read can meet */
    held_setup(828, 64);
    expect("a fault past the stored words is reported",
           evb_model_memory_fault(2, 0, 828, 64, 0x5) != 0);
    held_setup(832, 64);
    evb_model_memory_fault(3, 0, 832, 0, 0x3);
    expect("a second lost link in one fragment is reported",
           evb_model_memory_fault(3, 0, 832, 1, 0x3) != 0);
    held_setup(836, 64);
    evb_model_memory_fault(2, 0, 836, 5, 0x5);
    evb_model_reg_read(REG_SPY_EVENT_ID, 837, 0);
    expect("a fault in an event other than the frozen one is reported", evb_model_finish() != 0);
    held_setup(840, 64);
    write_reg(REG_SPY_CTRL, 0x4);
    evb_model_spy_frozen(0);
    expect("a fault after the release is reported", evb_model_memory_fault(2, 0, 840, 5, 0x5) != 0);
}

int main(void)
{
    printf("test_model: start\n");
    test_good_events();
    test_corruption();
    test_missing();
    test_order();
    test_flags_and_records();
    test_trigger();
    test_lossy();
    test_length_error();
    test_previous_accepted();
    test_unexpected_port();
    test_unexpected_after_load();
    test_class_on_join();
    test_hint();
    test_unsupported_share();
    test_registers();
    test_shadow_load();
    test_out_of_order();
    test_memory_faults();
    test_id_wrap();
    test_window_basic();
    test_window_edges();
    test_window_start();
    test_late_accept();
    test_random();
    test_monitor_registers();
    test_monitor_choice();
    test_monitor_copy();
    test_monitor_faults();
    test_spy_registers();
    test_spy_events();
    test_spy_faults();
    test_spy_held_faults();
    printf("test_model: %s, %d failures\n", failures ? "FAILED" : "passed", failures);
    return failures ? 1 : 0;
}
