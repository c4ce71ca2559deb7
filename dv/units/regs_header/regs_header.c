/* Register header table */

#include <stdint.h>
#include <stdio.h>

#define EVB_MODEL_NO_DPI
#include "../../../sw/evb_regs.h"
#include "../../model/evb_model.h"

/* One register: its offset, reset value and the value read back after all
 * ones are written, as the header gives them */
typedef struct {
    uint32_t addr;
    uint32_t reset;
    uint32_t after_ones;
    const char *name;
} header_entry;

#define MAX_ENTRIES 256

static header_entry entries[MAX_ENTRIES];
static int entry_count;

static void add(uint32_t addr, uint32_t reset, uint32_t after_ones, const char *name)
{
    if (entry_count < MAX_ENTRIES) {
        entries[entry_count].addr = addr;
        entries[entry_count].reset = reset;
        entries[entry_count].after_ones = after_ones;
        entries[entry_count].name = name;
        entry_count++;
    }
}

static void build_table(void)
{
    uint32_t class_ctrl_fields = EVB_CLASS_CTRL_LOSSLESS_MASK | EVB_CLASS_CTRL_ID_ORDERED_MASK |
                                 EVB_CLASS_CTRL_DEST_POLICY_MASK |
                                 EVB_CLASS_CTRL_TIMEOUT_FORWARD_MASK |
                                 EVB_CLASS_CTRL_ALPHA_LOG2_MASK;
    uint32_t w;
    uint32_t c;
    uint32_t p;

    if (entry_count) {
        return;
    }

    /* Live registers with a fixed value */
    add(EVB_REG_ID, EVB_ID_VALUE, EVB_ID_VALUE, "ID");
    add(EVB_REG_IRQ_ENABLE, EVB_IRQ_ENABLE_RESET, EVB_IRQ_ALL_MASK, "IRQ_ENABLE");
    add(EVB_REG_IRQ_STATUS, EVB_IRQ_STATUS_RESET, 0, "IRQ_STATUS");
    add(EVB_REG_ERR_COUNT, 0, 0, "ERR_COUNT");
    add(EVB_REG_ERR_POP, 0, 0, "ERR_POP");
    for (w = 0; w < 4; w++) {
        add(EVB_REG_ERR_HEAD(w), 0, 0, "ERR_HEAD");
    }
    add(EVB_REG_MON_CHARGED, 0, 0, "MON_CHARGED");

    /* Spy registers that answer without wait states; the rest need a frozen event */
    add(EVB_REG_SPY_CTRL, EVB_SPY_CTRL_RESET, EVB_SPY_CTRL_MODE_MASK, "SPY_CTRL");
    add(EVB_REG_SPY_MATCH, EVB_SPY_MATCH_RESET, 0xFFFFFFFFu, "SPY_MATCH");
    add(EVB_REG_SPY_STATUS, 0, 0, "SPY_STATUS");
    add(EVB_REG_SPY_CHARGED, 0, 0, "SPY_CHARGED");
    add(EVB_REG_SPY_EVENT_ID, 0, 0, "SPY_EVENT_ID");
    add(EVB_REG_SPY_EVENT_INFO, 0, 0, "SPY_EVENT_INFO");
    add(EVB_REG_SPY_PORTS, 0, 0, "SPY_PORTS");
    add(EVB_REG_SPY_SELECT, 0, EVB_SPY_SELECT_MASK, "SPY_SELECT");
    add(EVB_REG_SPY_WORD, 0, EVB_SPY_WORD_MASK, "SPY_WORD");

    /* Shadowed registers */
    add(EVB_REG_PORT_ENABLE, EVB_PORT_ENABLE_RESET, EVB_PORT_MASK_ALL, "PORT_ENABLE");
    add(EVB_REG_MODE, EVB_MODE_RESET, EVB_MODE_DATA_DRIVEN_MASK, "MODE");
    add(EVB_REG_DEST_ENABLE, EVB_DEST_ENABLE_RESET, EVB_DEST_ENABLE_MASK, "DEST_ENABLE");
    add(EVB_REG_ORPHAN_WAIT, EVB_ORPHAN_WAIT_RESET, EVB_ORPHAN_WAIT_MASK, "ORPHAN_WAIT");
    add(EVB_REG_BCID_MAX, EVB_BCID_MAX_RESET, EVB_BCID_MAX_MASK, "BCID_MAX");
    add(EVB_REG_XOFF_CELLS, EVB_XOFF_CELLS_RESET, EVB_CELLS_MASK, "XOFF_CELLS");
    add(EVB_REG_XON_CELLS, EVB_XON_CELLS_RESET, EVB_CELLS_MASK, "XON_CELLS");
    add(EVB_REG_HEADROOM_CELLS, EVB_HEADROOM_CELLS_RESET, EVB_CELLS_MASK, "HEADROOM_CELLS");
    add(EVB_REG_BUSY_MIN_TIME, EVB_BUSY_MIN_TIME_RESET, EVB_BUSY_MIN_TIME_MASK, "BUSY_MIN_TIME");
    add(EVB_REG_HANDLES_XOFF, EVB_HANDLES_XOFF_RESET, EVB_HANDLES_MASK, "HANDLES_XOFF");
    add(EVB_REG_HANDLES_XON, EVB_HANDLES_XON_RESET, EVB_HANDLES_MASK, "HANDLES_XON");
    add(EVB_REG_CAM_XOFF, EVB_CAM_XOFF_RESET, EVB_CAM_ENTRIES_MASK, "CAM_XOFF");
    add(EVB_REG_ID_WINDOW, EVB_ID_WINDOW_RESET, EVB_ID_WINDOW_MASK, "ID_WINDOW");
    add(EVB_REG_MON_DEST, EVB_MON_DEST_RESET, EVB_MON_DEST_MASK, "MON_DEST");
    add(EVB_REG_MON_CELLS, EVB_MON_CELLS_RESET, EVB_CELLS_MASK, "MON_CELLS");
    add(EVB_REG_MON_QUANTUM, EVB_MON_QUANTUM_RESET, EVB_MON_QUANTUM_MASK, "MON_QUANTUM");
    add(EVB_REG_SPY_CELLS, EVB_SPY_CELLS_RESET, EVB_CELLS_MASK, "SPY_CELLS");
    for (c = 0; c < EVB_NUM_CLASSES; c++) {
        add(EVB_REG_CLASS_CTRL(c), EVB_CLASS_CTRL_RESET, class_ctrl_fields, "CLASS_CTRL");
        add(EVB_REG_EXPECTED_PORTS(c), EVB_EXPECTED_PORTS_RESET, EVB_PORT_MASK_ALL,
            "EXPECTED_PORTS");
        add(EVB_REG_TIMEOUT_CYCLES(c), EVB_TIMEOUT_CYCLES_RESET, EVB_TIMEOUT_CYCLES_MASK,
            "TIMEOUT_CYCLES");
        add(EVB_REG_FRAG_MAX_CELLS(c), EVB_FRAG_MAX_CELLS_RESET, EVB_FRAG_MAX_CELLS_MASK,
            "FRAG_MAX_CELLS");
        add(EVB_REG_RESERVED_CELLS(c), EVB_RESERVED_CELLS_RESET, EVB_CELLS_MASK,
            "RESERVED_CELLS");
        add(EVB_REG_QUANTUM_BYTES(c), EVB_QUANTUM_BYTES_RESET, EVB_QUANTUM_BYTES_MASK,
            "QUANTUM_BYTES");
        add(EVB_REG_MON_PRESCALE(c), EVB_MON_PRESCALE_RESET, EVB_MON_PRESCALE_MASK,
            "MON_PRESCALE");
    }

    /* Statistics, which are read-only */
    for (p = 0; p < EVB_NUM_PORTS; p++) {
        add(EVB_REG_FRAGS_ACCEPTED(p), 0, 0, "FRAGS_ACCEPTED");
        add(EVB_REG_FRAGS_DROPPED(p), 0, 0, "FRAGS_DROPPED");
        add(EVB_REG_FRAGS_FLAGGED(p), 0, 0, "FRAGS_FLAGGED");
        add(EVB_REG_FRAMING_ERRORS(p), 0, 0, "FRAMING_ERRORS");
    }
    for (c = 0; c < EVB_NUM_CLASSES; c++) {
        add(EVB_REG_EVENTS_OPENED(c), 0, 0, "EVENTS_OPENED");
        add(EVB_REG_EVENTS_SENT(c), 0, 0, "EVENTS_SENT");
        add(EVB_REG_EVENTS_TIMED_OUT(c), 0, 0, "EVENTS_TIMED_OUT");
        add(EVB_REG_EVENTS_REFUSED(c), 0, 0, "EVENTS_REFUSED");
        add(EVB_REG_LATE_FRAGS(c), 0, 0, "LATE_FRAGS");
        add(EVB_REG_ORPHAN_FRAGS(c), 0, 0, "ORPHAN_FRAGS");
        add(EVB_REG_DUPLICATE_FRAGS(c), 0, 0, "DUPLICATE_FRAGS");
        add(EVB_REG_ACCEPTS_REJECTED(c), 0, 0, "ACCEPTS_REJECTED");
    }
    add(EVB_REG_ECC_CORRECTED, 0, 0, "ECC_CORRECTED");
    add(EVB_REG_ECC_UNCORRECTABLE, 0, 0, "ECC_UNCORRECTABLE");
    add(EVB_REG_DOUBLE_FREES, 0, 0, "DOUBLE_FREES");
    add(EVB_REG_LEAKED_CELLS, 0, 0, "LEAKED_CELLS");
    add(EVB_REG_ERR_RECORDS_LOST, 0, 0, "ERR_RECORDS_LOST");
    add(EVB_REG_CFG_REJECTS, 0, 0, "CFG_REJECTS");
    add(EVB_REG_TRUNCATED_FRAGS, 0, 0, "TRUNCATED_FRAGS");
    add(EVB_REG_ACCEPTS_RECEIVED, 0, 0, "ACCEPTS_RECEIVED");
    add(EVB_REG_OUT_OF_ORDER_OPENS, 0, 0, "OUT_OF_ORDER_OPENS");
    add(EVB_REG_OUT_OF_ORDER_FULL, 0, 0, "OUT_OF_ORDER_FULL");
    add(EVB_REG_OUT_OF_WINDOW_FRAGS, 0, 0, "OUT_OF_WINDOW_FRAGS");
    add(EVB_REG_SPY_MISSES, 0, 0, "SPY_MISSES");
    for (c = 0; c < EVB_NUM_CLASSES; c++) {
        add(EVB_REG_MON_COPIES(c), 0, 0, "MON_COPIES");
        add(EVB_REG_MON_SKIPS_QUEUE(c), 0, 0, "MON_SKIPS_QUEUE");
        add(EVB_REG_MON_SKIPS_CHARGE(c), 0, 0, "MON_SKIPS_CHARGE");
    }
    for (w = 0; w < EVB_NUM_BUSY_CAUSES; w++) {
        add(EVB_REG_BUSY_TIME(w), 0, 0, "BUSY_TIME");
    }

    /* CTRL last, because all ones starts a run and clears the statistics */
    add(EVB_REG_CTRL, EVB_CTRL_RESET, EVB_CTRL_BUSY_FORCE_MASK, "CTRL");
}

/* Hand one entry to the testbench; returns 0 past the end */
int regs_header_entry(int index, int *addr, int *reset, int *after_ones)
{
    build_table();
    if (index < 0 || index >= entry_count) {
        return 0;
    }
    *addr = (int)entries[index].addr;
    *reset = (int)entries[index].reset;
    *after_ones = (int)entries[index].after_ones;
    return 1;
}

/* Hand the header's error record types to the testbench, 1 to 6 in the order
 * of the specification's record type field; returns 0 past the end */
int regs_header_error_type(int index)
{
    static const uint32_t types[] = {
        EVB_ERR_TYPE_TIMEOUT_DISCARDED, EVB_ERR_TYPE_TIMEOUT_FORWARDED, EVB_ERR_TYPE_TRUNCATED,
        EVB_ERR_TYPE_ORPHAN,            EVB_ERR_TYPE_ACCEPT_REJECTED,   EVB_ERR_TYPE_OUT_OF_WINDOW,
    };
    if (index < 0 || index >= (int)(sizeof(types) / sizeof(types[0]))) {
        return 0;
    }
    return (int)types[index];
}

/* Hand the header's offsets and reset values that the RTL package also
 * names to the testbench, in the order the testbench lists them; returns -1
 * past the end */
int regs_header_package_value(int index)
{
    static const uint32_t values[] = {
        EVB_REG_MON_CHARGED,     EVB_REG_MON_DEST,         EVB_REG_MON_CELLS,
        EVB_REG_MON_QUANTUM,     EVB_REG_MON_PRESCALE(0),  EVB_REG_MON_PRESCALE(1),
        EVB_REG_MON_COPIES(0),   EVB_REG_MON_COPIES(1),    EVB_MON_CELLS_RESET,
        EVB_MON_QUANTUM_RESET,   EVB_REG_ID_WINDOW,        EVB_REG_QUANTUM_BYTES(0),
        EVB_REG_OUT_OF_WINDOW_FRAGS, EVB_REG_ERR_HEAD(0),  EVB_REG_BUSY_TIME(0),
        EVB_REG_SPY_CTRL,        EVB_REG_SPY_MATCH,        EVB_REG_SPY_STATUS,
        EVB_REG_SPY_CHARGED,     EVB_REG_SPY_EVENT_ID,     EVB_REG_SPY_EVENT_INFO,
        EVB_REG_SPY_PORTS,       EVB_REG_SPY_SELECT,       EVB_REG_SPY_FRAG_LEN,
        EVB_REG_SPY_FRAG_INFO,   EVB_REG_SPY_WORD,         EVB_REG_SPY_DATA,
        EVB_REG_SPY_CELLS,       EVB_SPY_CELLS_RESET,      EVB_REG_SPY_MISSES,
        EVB_SPY_WAIT_LIMIT,      EVB_IRQ_SPY_FROZEN_MASK,  EVB_IRQ_ALL_MASK,
        EVB_SPY_CTRL_ARM_MASK,   EVB_SPY_CTRL_DISARM_MASK, EVB_SPY_CTRL_RELEASE_MASK,
        EVB_SPY_CTRL_MODE_SHIFT, EVB_SPY_MODE_ID,          EVB_SPY_MODE_CLASS,
        EVB_SPY_MODE_DEST,       EVB_SPY_MODE_NONE,        EVB_SPY_STATUS_ARMED_MASK,
        EVB_SPY_STATUS_FROZEN_MASK, EVB_SPY_STATUS_DATA_ERROR_MASK,
        EVB_SPY_STATUS_LINK_ERROR_MASK, EVB_SPY_STATUS_TIMEOUT_MASK,
        EVB_SPY_SELECT_MASK,     EVB_SPY_WORD_MASK,
    };
    if (index < 0 || index >= (int)(sizeof(values) / sizeof(values[0]))) {
        return -1;
    }
    return (int)values[index];
}

/* Hand the header's ID_WINDOW limits to the testbench: 0 for the smallest
 * valid value, 1 for the largest, and 2 for the reset value */
int regs_header_window_limit(int which)
{
    switch (which) {
    case 0:
        return (int)EVB_ID_WINDOW_MIN;
    case 1:
        return (int)EVB_ID_WINDOW_MAX;
    default:
        return (int)EVB_ID_WINDOW_RESET;
    }
}

/* Check every entry against the reference model after its reset and after
 * all ones are written while drained; returns the mismatches */
int regs_header_model_check(void)
{
    int mismatches = 0;
    int i;

    build_table();
    evb_model_init(EVB_NUM_PORTS, EVB_NUM_DESTS, EVB_NUM_CELLS, EVB_NUM_HANDLES);
    evb_model_reset();
    for (i = 0; i < entry_count; i++) {
        if (evb_model_check_read((int)entries[i].addr, (int)entries[i].reset)) {
            printf("regs_header: %s at 0x%03X resets to 0x%08X in the header: %s\n",
                   entries[i].name, entries[i].addr, entries[i].reset, evb_model_message());
            mismatches++;
        }
    }
    for (i = 0; i < entry_count; i++) {
        if (entries[i].addr == EVB_REG_CTRL) {
            continue;
        }
        evb_model_reg_write((int)entries[i].addr, -1, 0xF, 1, 10 + i);
        if (evb_model_check_read((int)entries[i].addr, (int)entries[i].after_ones)) {
            printf("regs_header: %s at 0x%03X reads 0x%08X after all ones in the header: %s\n",
                   entries[i].name, entries[i].addr, entries[i].after_ones,
                   evb_model_message());
            mismatches++;
        }
    }
    printf("regs_header: %d registers checked against the model, %d mismatches\n", entry_count,
           mismatches);
    return mismatches;
}
