/* Register and statistics model */

#include <stdio.h>
#include <string.h>

#define EVB_MODEL_NO_DPI
#include "evb_model.h"
#include "evb_model_internal.h"

/* Register offsets */
#define REG_ID 0x000
#define REG_CTRL 0x004
#define REG_STATUS 0x008
#define REG_IRQ_STATUS 0x00C
#define REG_IRQ_ENABLE 0x010
#define REG_BUSY_STATUS 0x014
#define REG_FREE_CELLS 0x018
#define REG_FREE_HANDLES 0x01C
#define REG_CAM_USED 0x020
#define REG_ERR_COUNT 0x024
#define REG_ERR_POP 0x028
#define REG_ERR_HEAD 0x030
#define REG_MON_CHARGED 0x040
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
#define REG_SHADOW_FIRST 0x100
#define REG_SHADOW_LAST 0x140
#define REG_CLASS_BASE 0x200
#define CLASS_STRIDE 0x20
#define REG_PORT_STAT_BASE 0x400
#define PORT_STAT_STRIDE 0x10
#define REG_CLASS_STAT_BASE 0x500
#define CLASS_STAT_STRIDE 0x20
#define REG_GLOBAL_STAT_BASE 0x580
#define REG_MONITOR_STAT_BASE 0x5C0
#define MONITOR_STAT_STRIDE 0x10
#define REG_BUSY_TIME_BASE 0x600

#define BLOCK_ID 0xEB0C0001u

/* SPY_CTRL fields */
#define SPY_ARM 0x1u
#define SPY_DISARM 0x2u
#define SPY_RELEASE 0x4u
#define SPY_MODE_SHIFT 4
#define SPY_MODE_NONE 3u

/* Bits that a spy register can have set */
#define SPY_STATUS_BITS 0x0Fu
#define SPY_INFO_BITS 0x1E330FFFu
#define SPY_FRAG_LEN_BITS 0x1FFF1FFFu
#define SPY_FRAG_INFO_BITS 0xFF9F0FFFu
#define SPY_WORD_BITS 0xFFFu

/* Count fields are as wide as the full build needs in every build */
#define FULL_BUILD_CELLS 32768
#define FULL_BUILD_HANDLES 512
#define FULL_BUILD_CAM 8
#define IRQ_CAUSES_MASK 0xFFu

/* How a read is checked */
typedef struct {
    int pslverr;
    uint32_t value;
    uint32_t exact_bits;
    int is_range;
    long long lo;
    long long hi;
} read_rule;

enum register_kind {
    REGISTER_NONE,
    REGISTER_LIVE,
    REGISTER_SHADOW,
    REGISTER_STAT
};

static uint32_t width_mask(long long largest)
{
    uint32_t mask = 0;

    while ((long long)mask < largest) {
        mask = (mask << 1) | 1;
    }
    return mask;
}

/* Field of the shadow copy at addr, with its writable bits */
static uint32_t *shadow_field(model_config *config, uint32_t addr, uint32_t *mask)
{
    uint32_t cells = width_mask(FULL_BUILD_CELLS);
    uint32_t handles = width_mask(FULL_BUILD_HANDLES);

    if (addr >= REG_CLASS_BASE && addr < REG_CLASS_BASE + NUM_CLASSES * CLASS_STRIDE) {
        int cls = (int)((addr - REG_CLASS_BASE) / CLASS_STRIDE);

        switch ((addr - REG_CLASS_BASE) % CLASS_STRIDE) {
        case 0x00:
            *mask = 0x71F;
            return &config->class_ctrl[cls];
        case 0x04:
            *mask = evb_model.port_mask;
            return &config->expected[cls];
        case 0x08:
            *mask = 0x3FFFFFF;
            return &config->timeout[cls];
        case 0x0C:
            *mask = 0x1FF;
            return &config->frag_max_cells[cls];
        case 0x10:
            *mask = cells;
            return &config->reserved_cells[cls];
        case 0x14:
            *mask = 0xFFFF;
            return &config->quantum[cls];
        case 0x18:
            *mask = 0xFFFF;
            return &config->mon_prescale[cls];
        default:
            return NULL;
        }
    }
    switch (addr) {
    case 0x100:
        *mask = evb_model.port_mask;
        return &config->port_enable;
    case 0x104:
        *mask = 1;
        return &config->mode;
    case 0x108:
        *mask = 0xF;
        return &config->dest_enable;
    case 0x10C:
        *mask = 0xFFFF;
        return &config->orphan_wait;
    case 0x110:
        *mask = 0xFFF;
        return &config->bcid_max;
    case 0x114:
        *mask = cells;
        return &config->xoff_cells;
    case 0x118:
        *mask = cells;
        return &config->xon_cells;
    case 0x11C:
        *mask = cells;
        return &config->headroom_cells;
    case 0x120:
        *mask = 0xFFFF;
        return &config->busy_min_time;
    case 0x124:
        *mask = handles;
        return &config->handles_xoff;
    case 0x128:
        *mask = handles;
        return &config->handles_xon;
    case 0x12C:
        *mask = width_mask(FULL_BUILD_CAM);
        return &config->cam_xoff;
    case 0x130:
        *mask = 0x7FFFFFFF;
        return &config->id_window;
    case 0x134:
        *mask = 0x3;
        return &config->mon_dest;
    case 0x138:
        *mask = cells;
        return &config->mon_cells;
    case 0x13C:
        *mask = 0xFFFF;
        return &config->mon_quantum;
    case 0x140:
        *mask = cells;
        return &config->spy_cells;
    default:
        return NULL;
    }
}

/* Counter of the monitoring block of a class, -1 outside it */
static int monitor_counter(uint32_t addr)
{
    uint32_t offset;

    if (addr < REG_MONITOR_STAT_BASE ||
        addr >= REG_MONITOR_STAT_BASE + NUM_CLASSES * MONITOR_STAT_STRIDE) {
        return -1;
    }
    offset = (addr - REG_MONITOR_STAT_BASE) % MONITOR_STAT_STRIDE;
    return offset / 4 < STAT_MONITOR_COUNTERS ? (int)(offset / 4) : -1;
}

static int is_statistic(uint32_t addr)
{
    return monitor_counter(addr) >= 0 || (addr >= REG_PORT_STAT_BASE && addr < REG_PORT_STAT_BASE + MAX_PORTS * PORT_STAT_STRIDE) ||
           (addr >= REG_CLASS_STAT_BASE &&
            addr < REG_CLASS_STAT_BASE + NUM_CLASSES * CLASS_STAT_STRIDE) ||
           (addr >= REG_GLOBAL_STAT_BASE && addr < REG_GLOBAL_STAT_BASE + 4 * STAT_GLOBAL_COUNTERS) ||
           (addr >= REG_BUSY_TIME_BASE && addr < REG_BUSY_TIME_BASE + 4 * STAT_BUSY_COUNTERS);
}

static int register_kind(uint32_t addr)
{
    uint32_t mask;

    if (addr & 3) {
        return REGISTER_NONE;
    }
    if (addr <= REG_ERR_POP || (addr >= REG_ERR_HEAD && addr <= REG_ERR_HEAD + 0xC) ||
        addr == REG_MON_CHARGED || (addr >= REG_SPY_CTRL && addr <= REG_SPY_DATA)) {
        return REGISTER_LIVE;
    }
    if (shadow_field(&evb_model.shadow, addr, &mask)) {
        return REGISTER_SHADOW;
    }
    if (is_statistic(addr)) {
        return REGISTER_STAT;
    }
    return REGISTER_NONE;
}

static uint32_t strobe_mask(int strobe)
{
    uint32_t mask = 0;
    int byte;

    for (byte = 0; byte < 4; byte++) {
        if ((strobe >> byte) & 1) {
            mask |= 0xFFu << (8 * byte);
        }
    }
    return mask;
}

/* Reset values */

void model_registers_reset(void)
{
    model_config *config = &evb_model.shadow;
    uint32_t frag_max = (uint32_t)(evb_model.num_cells / (evb_model.num_ports * 8));
    int cls;

    if (frag_max > MAX_PAYLOAD_WORDS / CELL_WORDS) {
        frag_max = MAX_PAYLOAD_WORDS / CELL_WORDS;
    }
    memset(config, 0, sizeof *config);
    config->port_enable = evb_model.port_mask;
    config->mode = 1;
    config->dest_enable = 0xF;
    config->orphan_wait = 1024;
    config->bcid_max = 3563;
    config->xoff_cells = (uint32_t)evb_model.num_cells / 8;
    config->xon_cells = (uint32_t)evb_model.num_cells / 4;
    config->headroom_cells = (uint32_t)evb_model.num_cells / 8;
    config->busy_min_time = 64;
    config->handles_xoff = (uint32_t)evb_model.num_handles / 8;
    config->handles_xon = (uint32_t)evb_model.num_handles / 4;
    config->cam_xoff = (uint32_t)evb_model.num_cam - 1;
    config->id_window = 65536;
    config->mon_dest = 0;
    config->mon_cells = (uint32_t)evb_model.num_cells / 8;
    config->mon_quantum = 16384;
    config->spy_cells = (uint32_t)evb_model.num_cells / 8;
    for (cls = 0; cls < NUM_CLASSES; cls++) {
        config->class_ctrl[cls] = 0x15;
        config->expected[cls] = evb_model.port_mask;
        config->timeout[cls] = 60000;
        config->frag_max_cells[cls] = frag_max;
        config->reserved_cells[cls] = 0;
        config->quantum[cls] = 16384;
        config->mon_prescale[cls] = 0;
    }
    evb_model.active = *config;
    evb_model.loaded_valid = 0;
    evb_model.write_waiting = 0;
    memset(evb_model.unsupported_reported, 0, sizeof evb_model.unsupported_reported);
    evb_model.busy_force = 0;
    evb_model.irq_enable = 0;
    evb_model.irq_cfg_reject = 0;
    evb_model.irq_memory = 0;
    evb_model.irq_memory_maybe = 0;

    /* Reset ends a freeze and disarms the spy */
    evb_model.spy_mode = 0;
    evb_model.spy_match = 0;
    evb_model.spy_select = 0;
    evb_model.spy_word = 0;
    evb_model.spy_word_known = 1;
    evb_model.spy_used = 0;
    evb_model.spy_armed = 0;
    evb_model.spy_frozen = 0;
    evb_model.spy_held = 0;
    evb_model.spy_irq_clear = 1;
    evb_model.spy_misses_possible = 0;
    evb_model.spy_ecc_open = 0;
    evb_model.spy_event_valid = 0;
    evb_model.spy_event_freeze = -1;
    evb_model.spy_reads_since_release = 0;
}

void model_stats_clear(void)
{
    int index;

    evb_model.stat_epoch++;
    evb_model.accepts_received = 0;
    memset(evb_model.accepts_rejected, 0, sizeof evb_model.accepts_rejected);
    evb_model.cfg_rejects = 0;
    evb_model.ecc_corrected = 0;
    evb_model.ecc_uncorrectable = 0;
    memset(&evb_model.leaked, 0, sizeof evb_model.leaked);
    memset(&evb_model.ecc_extra_corrected, 0, sizeof evb_model.ecc_extra_corrected);
    memset(&evb_model.ecc_extra_uncorrectable, 0, sizeof evb_model.ecc_extra_uncorrectable);
    memset(&evb_model.finished_stats, 0, sizeof evb_model.finished_stats);

    /* A clear under traffic may fall between a choice and its copy */
    memset(evb_model.stat_chosen, 0, sizeof evb_model.stat_chosen);
    memset(evb_model.stat_copies, 0, sizeof evb_model.stat_copies);
    memset(evb_model.stat_monitored, 0, sizeof evb_model.stat_monitored);
    evb_model.monitor_stats_inexact = !evb_model.settled;

    /* Misses and the spy's ECC counts carry on while it may be armed or hold an event */
    evb_model.spy_misses_possible = evb_model.spy_armed && evb_model.spy_mode != SPY_MODE_NONE;
    evb_model.spy_ecc_open = evb_model.spy_held && evb_model.spy_ecc_open;
    evb_model.stats_dirty = 1;

    /* Move faults still unsettled to the new epoch, where the reads before
     * the clear no longer count and the freeing may have come before it */
    for (index = 0; index < evb_model.held_fault_count; index++) {
        held_fault *fault = &evb_model.held_faults[index];

        if (!fault->settled) {
            fault->stat_epoch = evb_model.stat_epoch;
            fault->clean = 0;
            fault->reads_lo = 0;
            fault->reads_hi = 0;
            fault->freeing_open = fault->released;
        }
    }
}

/* Writes */

static void reject_write(uint32_t addr)
{
    evb_model.cfg_rejects++;
    evb_model.irq_cfg_reject = 1;
    evb_model.stats_dirty = 1;
    if (evb_model.settled && !evb_model.spy_held) {
        model_mismatch("write to 0x%03X was rejected while the block was drained", addr);
    }
}

/* A frozen event is in flight, so the block cannot take a shadowed write or
 * run start. An accepted one proves the block drained, so the cells of a
 * released event have been freed. */
static void refuse_while_frozen(uint32_t addr)
{
    if (evb_model.spy_frozen) {
        model_mismatch("write to 0x%03X was accepted while an event was frozen", addr);
    }
    evb_model.spy_held = evb_model.spy_frozen;
}

/* End the freeze of the faults held in the frozen event */
static void held_release(void)
{
    int index;

    for (index = 0; index < evb_model.held_fault_count; index++) {
        held_fault *fault = &evb_model.held_faults[index];

        if (fault->freeze == evb_model.spy_freezes) {
            fault->released = 1;
        }
    }
}

/* Count the held faults that a spy data read can meet. A read walks one chain
 * of the selected fragment up to the cell of its word, and meets each cell
 * and link word at most once. */
static void held_data_read(void)
{
    uint32_t cell = evb_model.spy_word / CELL_WORDS;
    int index;

    evb_model.spy_reads_since_release++;
    if (!evb_model.spy_frozen) {
        return;
    }
    for (index = 0; index < evb_model.held_fault_count; index++) {
        held_fault *fault = &evb_model.held_faults[index];
        int link = FAULT_IN_LINK(fault->kind);
        uint32_t base = link ? fault->position : fault->position / CELL_WORDS;

        if (fault->freeze != evb_model.spy_freezes || fault->released ||
            fault->port != (int)evb_model.spy_select || cell >= fault->cells || cell < base ||
            (cell - base) % FRAGMENT_CHAINS != 0) {
            continue;
        }

        /* The link word of the last cell of a chain is never checked */
        if (link && base + FRAGMENT_CHAINS >= fault->cells) {
            continue;
        }
        fault->reads_hi++;
        evb_model.stats_dirty = 1;

        /* The first read that needs the faulted cell, or the link behind it, meets it */
        if (fault->clean && !held_cell_cut(fault, base) && (link ? cell > base : cell == base)) {
            fault->reads_lo = 1;
        }
    }
}

/* Spy control write */
static void spy_control(uint32_t value, uint32_t bytes)
{
    if (!(bytes & 0xFF)) {
        return;
    }
    if (value & SPY_ARM) {
        evb_model.spy_mode = (value >> SPY_MODE_SHIFT) & 3;
    }
    if (value & SPY_DISARM) {
        evb_model.spy_armed = 0;
    } else if (value & SPY_ARM) {
        evb_model.spy_armed = 1;
        evb_model.spy_used = 1;
        evb_model.spy_irq_clear = 0;
        if (evb_model.spy_mode != SPY_MODE_NONE) {
            evb_model.spy_misses_possible = 1;
        }
    }

    /* FROZEN clears in the next cycle, and the cells are freed later */
    if (value & SPY_RELEASE) {
        if (evb_model.spy_frozen) {
            held_release();
        }
        evb_model.spy_frozen = 0;
        evb_model.spy_reads_since_release = 0;
    }
}

void evb_model_spy_frozen(int frozen)
{
    if (frozen) {
        if (!evb_model.spy_frozen) {
            evb_model.spy_freezes++;
        }
        evb_model.spy_frozen = 1;
        evb_model.spy_held = 1;
        evb_model.spy_used = 1;
        evb_model.spy_irq_clear = 0;
        evb_model.settled = 0;
        evb_model.stats_dirty = 1;

        /* Reads of a faulted event by the spy and its freeing count in ECC */
        if (model_any_fault()) {
            evb_model.spy_ecc_open = 1;
        }
    } else {
        if (evb_model.spy_frozen) {
            held_release();
        }
        evb_model.spy_frozen = 0;
    }
}

void evb_model_reg_read(int addr, int value, int error)
{
    uint32_t address = (uint32_t)addr & 0xFFF;

    if (address == REG_SPY_EVENT_ID && !error) {
        evb_model.spy_event_valid = 1;
        evb_model.spy_event_id = (uint32_t)value;

        /* Faults reported after the send must lie in the frozen event */
        if (evb_model.spy_frozen) {
            int index;

            evb_model.spy_event_freeze = evb_model.spy_freezes;
            for (index = 0; index < evb_model.held_fault_count; index++) {
                const held_fault *fault = &evb_model.held_faults[index];

                if (fault->freeze == evb_model.spy_freezes && fault->id != (uint32_t)value) {
                    model_mismatch("memory fault reported in sent event %u, but event %u is frozen",
                                   fault->id, (uint32_t)value);
                }
            }
        }
    }
    if (address >= REG_SPY_FRAG_LEN && address <= REG_SPY_DATA && address != REG_SPY_WORD &&
        model_any_fault()) {
        evb_model.spy_ecc_open = 1;
        evb_model.stats_dirty = 1;
    }
    if (address == REG_SPY_DATA) {
        held_data_read();
    }
    if (address == REG_SPY_DATA && !error) {
        evb_model.spy_word = (evb_model.spy_word + 1) & SPY_WORD_BITS;
        evb_model.spy_word_known = 0;
    }
}

/* Make the loaded copy active for a transfer that starts in cycle */
void model_config_advance(long long cycle)
{
    if (!evb_model.loaded_valid || cycle < evb_model.loaded_cycle) {
        return;
    }
    evb_model.active = evb_model.loaded;
    evb_model.loaded_valid = 0;
    memset(evb_model.unsupported_reported, 0, sizeof evb_model.unsupported_reported);
    evb_model.stats_dirty = 1;
}

void evb_model_drained(long long cycle)
{
    /* Every transfer before a drained cycle has been reported */
    if (evb_model.loaded_valid) {
        model_config_advance(evb_model.loaded_cycle);
    }
    if (!evb_model.write_waiting) {
        return;
    }
    if (cycle <= evb_model.write_cycle) {
        model_mismatch("drained cycle %lld is not after the shadowed write of cycle %lld", cycle,
                       evb_model.write_cycle);
        return;
    }
    evb_model.loaded = evb_model.shadow;
    evb_model.loaded_valid = 1;
    evb_model.loaded_cycle = cycle;
    evb_model.write_waiting = 0;
}

int evb_model_reg_write(int addr, int data, int strobe, int accepted, long long cycle)
{
    uint32_t address = (uint32_t)addr & 0xFFF;
    uint32_t bytes = strobe_mask(strobe);
    uint32_t value = (uint32_t)data;
    int kind = register_kind(address);
    int index;

    if (kind == REGISTER_NONE) {
        if (accepted) {
            model_mismatch("write to unlisted address 0x%03X was accepted", address);
        }
        return 0;
    }

    if (kind == REGISTER_SHADOW) {
        uint32_t mask;
        uint32_t *field = shadow_field(&evb_model.shadow, address, &mask);

        if (!accepted) {
            reject_write(address);
            return 0;
        }
        refuse_while_frozen(address);
        *field = ((*field & ~bytes) | (value & bytes)) & mask;

        /* Hold the write until the block is drained in a later cycle */
        evb_model.write_waiting = 1;
        evb_model.write_cycle = cycle;
        return 1;
    }

    if (address == REG_CTRL && (bytes & 1) && (value & 1)) {
        if (!accepted) {
            reject_write(address);
            return 0;
        }
        refuse_while_frozen(address);
        model_run_start();
    } else if (!accepted) {
        model_mismatch("write to register 0x%03X returned pslverr", address);
        return 0;
    }

    switch (address) {
    case REG_CTRL:
        if (bytes & 0xFF) {
            evb_model.busy_force = (value >> 1) & 1;
            if (value & 4) {
                model_stats_clear();
            }
        }
        break;
    case REG_IRQ_STATUS:
        if ((bytes & 1) && (value & 1)) {
            evb_model.irq_cfg_reject = 0;
        }

        /* A freeze can raise the cause again while the spy may be armed */
        if ((bytes & 1) && (value & IRQ_SPY_FROZEN) && !evb_model.spy_armed) {
            evb_model.spy_irq_clear = 1;
        }
        evb_model.irq_memory &= ~(value & bytes);
        evb_model.irq_memory_maybe &= ~(value & bytes);
        for (index = 0; index < evb_model.held_fault_count; index++) {
            held_fault *fault = &evb_model.held_faults[index];
            uint32_t cause = fault->kind == FAULT_CORRECTED || fault->kind == FAULT_LINK_CORRECTED
                                 ? IRQ_ECC_CORRECTED
                                 : IRQ_ECC_UNCORRECTABLE;

            if (!fault->settled && (value & bytes & cause)) {
                fault->irq_cleared = 1;
                fault->irq_cleared_released |= fault->released;
            }
        }
        break;
    case REG_IRQ_ENABLE:
        evb_model.irq_enable = ((evb_model.irq_enable & ~bytes) | (value & bytes)) & IRQ_CAUSES_MASK;
        break;
    case REG_SPY_CTRL:
        spy_control(value, bytes);
        break;
    case REG_SPY_MATCH:
        evb_model.spy_match = (evb_model.spy_match & ~bytes) | (value & bytes);
        break;
    case REG_SPY_SELECT:
        if (bytes & 0xFF) {
            evb_model.spy_select = value & 0xF;
        }
        break;
    case REG_SPY_WORD:
        evb_model.spy_word = ((evb_model.spy_word & ~bytes) | (value & bytes)) & SPY_WORD_BITS;
        evb_model.spy_word_known = 1;
        break;
    default:
        break;
    }
    return 0;
}

/* Statistics lookup */

static count_range unbounded_from(long long lo)
{
    count_range range;

    range.lo = lo;
    range.hi = NEVER_CYCLE;
    return range;
}

static int statistic_range(uint32_t addr, count_range *range, int *absent)
{
    const stat_table *table;
    int settled;

    *absent = 0;
    if (evb_model.stats_dirty && evb_model.settled) {
        model_compute_stats();
    }
    settled = evb_model.settled && !evb_model.stats_dirty;
    table = settled ? &evb_model.stats : &evb_model.finished_stats;

    if (addr >= REG_PORT_STAT_BASE && addr < REG_PORT_STAT_BASE + MAX_PORTS * PORT_STAT_STRIDE) {
        int port = (int)((addr - REG_PORT_STAT_BASE) / PORT_STAT_STRIDE);
        int counter = (int)((addr - REG_PORT_STAT_BASE) % PORT_STAT_STRIDE) / 4;

        if (port >= evb_model.num_ports) {
            *absent = 1;
            range->lo = range->hi = 0;
            return 1;
        }
        *range = table->port[port][counter];
    } else if (addr >= REG_CLASS_STAT_BASE &&
               addr < REG_CLASS_STAT_BASE + NUM_CLASSES * CLASS_STAT_STRIDE) {
        int cls = (int)((addr - REG_CLASS_STAT_BASE) / CLASS_STAT_STRIDE);
        int counter = (int)((addr - REG_CLASS_STAT_BASE) % CLASS_STAT_STRIDE) / 4;

        *range = table->cls[cls][counter];
    } else if (addr >= REG_GLOBAL_STAT_BASE &&
               addr < REG_GLOBAL_STAT_BASE + 4 * STAT_GLOBAL_COUNTERS) {
        *range = table->global[(addr - REG_GLOBAL_STAT_BASE) / 4];
    } else if (monitor_counter(addr) >= 0) {
        int cls = (int)((addr - REG_MONITOR_STAT_BASE) / MONITOR_STAT_STRIDE);

        *range = table->monitor[cls][monitor_counter(addr)];
    } else if (addr >= REG_BUSY_TIME_BASE && addr < REG_BUSY_TIME_BASE + 4 * STAT_BUSY_COUNTERS) {
        *range = unbounded_from(0);
        return 1;
    } else {
        return 0;
    }
    if (!settled) {
        *range = unbounded_from(range->lo);
    }
    return 1;
}

/* Read rules */

static void rule_exact(read_rule *rule, uint32_t value)
{
    rule->value = value;
    rule->exact_bits = 0xFFFFFFFFu;
}

static void rule_range(read_rule *rule, long long lo, long long hi)
{
    rule->is_range = 1;
    rule->lo = lo;
    rule->hi = hi;
}

/* Spy registers that follow the freeze. Until the spy is first armed after
 * reset they hold their reset values, and the reads of a frozen event end
 * with an error. */
static void spy_read_rule(uint32_t addr, read_rule *rule)
{
    uint32_t cap;

    if (!evb_model.spy_used) {
        rule->pslverr = addr == REG_SPY_FRAG_LEN || addr == REG_SPY_FRAG_INFO ||
                        addr == REG_SPY_DATA;
        rule_exact(rule, 0);
        return;
    }
    switch (addr) {
    case REG_SPY_STATUS:
        /* A block that works never reaches the wait limit */
        rule->exact_bits = ~SPY_STATUS_BITS;
        break;
    case REG_SPY_CHARGED:
        /* The charge of a released event returns before the block drains */
        if (evb_model.settled) {
            rule_exact(rule, 0);
            break;
        }
        cap = evb_model.active.spy_cells;
        if (evb_model.loaded_valid && evb_model.loaded.spy_cells > cap) {
            cap = evb_model.loaded.spy_cells;
        }
        rule_range(rule, 0, cap & 0xFFFF);
        break;
    case REG_SPY_EVENT_INFO:
        rule->exact_bits = ~SPY_INFO_BITS;
        break;
    case REG_SPY_PORTS:
        rule->exact_bits = ~(evb_model.port_mask | evb_model.port_mask << 16);
        break;
    case REG_SPY_FRAG_LEN:
        rule->exact_bits = ~SPY_FRAG_LEN_BITS;
        break;
    case REG_SPY_FRAG_INFO:
        rule->exact_bits = ~SPY_FRAG_INFO_BITS;
        break;
    default:
        rule->exact_bits = 0;
        break;
    }
}

/* Field checks of spy reads beyond their known bits */
static int spy_fields_bad(uint32_t addr, uint32_t data)
{
    switch (addr) {
    case REG_SPY_PORTS:
        if ((data & 0xFFFF) & ~(data >> 16)) {
            model_mismatch("SPY_PORTS 0x%08X: received ports that are not expected", data);
            return 1;
        }
        break;
    case REG_SPY_FRAG_LEN:
        if ((data & 0x1FFF) > MAX_PAYLOAD_WORDS || (data >> 16) > (data & 0x1FFF)) {
            model_mismatch("SPY_FRAG_LEN 0x%08X: length above 4096 or stored words above it",
                           data);
            return 1;
        }
        break;
    case REG_SPY_FRAG_INFO:
        if ((data >> 23) > MAX_PAYLOAD_WORDS / CELL_WORDS) {
            model_mismatch("SPY_FRAG_INFO 0x%08X: more than 256 stored cells", data);
            return 1;
        }
        break;
    default:
        break;
    }
    return 0;
}

static void read_rule_of(uint32_t addr, read_rule *rule)
{
    int kind = register_kind(addr);

    memset(rule, 0, sizeof *rule);
    if (kind == REGISTER_NONE) {
        rule->pslverr = 1;
        rule_exact(rule, 0);
        return;
    }
    if (kind == REGISTER_SHADOW) {
        uint32_t mask;

        rule_exact(rule, *shadow_field(&evb_model.shadow, addr, &mask));
        return;
    }
    if (kind == REGISTER_STAT) {
        count_range range = {0, 0};
        int absent;

        statistic_range(addr, &range, &absent);
        if (absent) {
            rule_exact(rule, 0);
        } else {
            rule_range(rule, range.lo, range.hi);
        }
        return;
    }

    switch (addr) {
    case REG_ID:
        rule_exact(rule, BLOCK_ID);
        break;
    case REG_CTRL:
        rule_exact(rule, evb_model.busy_force << 1);
        break;
    case REG_STATUS:
        rule->value = ((uint32_t)config_invalid(evb_model.loaded_valid ? &evb_model.loaded
                                                                       : &evb_model.active)
                       << 1) |
                      (uint32_t)evb_model.settled;
        rule->exact_bits = ~4u;

        /* A write under traffic loads at a drained cycle the testbench may not know */
        if (evb_model.write_waiting) {
            rule->exact_bits &= ~2u;
        }
        if (!evb_model.settled) {
            rule->exact_bits &= ~1u;
        }
        break;
    case REG_IRQ_STATUS:
        /* Memory causes are known once the block has drained, records are timing */
        rule->value = evb_model.irq_cfg_reject | evb_model.irq_memory;
        rule->exact_bits = evb_model.settled ? ~0x20u : ~0x30u;
        rule->exact_bits &= ~evb_model.irq_memory_maybe;
        if (!evb_model.settled) {
            rule->exact_bits &= ~(IRQ_ECC_UNCORRECTABLE | IRQ_LEAK | IRQ_ECC_CORRECTED);
        } else if (evb_model.leaked.lo == 0 && evb_model.leaked.hi > 0) {
            rule->exact_bits &= ~IRQ_LEAK;
        }
        if (!evb_model.spy_irq_clear) {
            rule->exact_bits &= ~IRQ_SPY_FROZEN;
        }
        break;
    case REG_IRQ_ENABLE:
        rule_exact(rule, evb_model.irq_enable);
        break;
    case REG_BUSY_STATUS:
        rule->value = evb_model.busy_force << 5;
        rule->exact_bits = ~0x1Fu;
        break;
    case REG_FREE_CELLS:
        if (evb_model.settled) {
            rule_exact(rule, (uint32_t)evb_model.num_cells);
        } else {
            rule_range(rule, 0, evb_model.num_cells);
        }
        break;
    case REG_FREE_HANDLES:
        if (evb_model.settled) {
            rule_exact(rule, (uint32_t)evb_model.num_handles);
        } else {
            rule_range(rule, 0, evb_model.num_handles);
        }
        break;
    case REG_CAM_USED:
        if (evb_model.settled) {
            rule_exact(rule, 0);
        } else {
            rule_range(rule, 0, evb_model.num_cam);
        }
        break;
    case REG_ERR_COUNT:
        /* Drained means every record has been popped */
        if (evb_model.settled) {
            rule_exact(rule, 0);
        } else {
            rule_range(rule, 0, ERROR_QUEUE_DEPTH);
        }
        break;
    case REG_ERR_POP:
        rule_exact(rule, 0);
        break;
    case REG_MON_CHARGED:
        /* The drain frees every cell kept for a copy and recovers leaked ones */
        if (evb_model.settled) {
            rule_exact(rule, 0);
        } else {
            uint32_t cap = evb_model.active.mon_cells;

            if (evb_model.loaded_valid && evb_model.loaded.mon_cells > cap) {
                cap = evb_model.loaded.mon_cells;
            }
            rule_range(rule, 0, cap & 0xFFFF);
        }
        break;
    case REG_SPY_CTRL:
        rule_exact(rule, evb_model.spy_mode << SPY_MODE_SHIFT);
        break;
    case REG_SPY_MATCH:
        rule_exact(rule, evb_model.spy_match);
        break;
    case REG_SPY_SELECT:
        rule_exact(rule, evb_model.spy_select);
        break;
    case REG_SPY_WORD:
        /* A data read that ends without an error adds one */
        rule->value = evb_model.spy_word;
        rule->exact_bits = evb_model.spy_word_known ? 0xFFFFFFFFu : ~SPY_WORD_BITS;
        break;
    case REG_SPY_STATUS:
    case REG_SPY_CHARGED:
    case REG_SPY_EVENT_ID:
    case REG_SPY_EVENT_INFO:
    case REG_SPY_PORTS:
    case REG_SPY_FRAG_LEN:
    case REG_SPY_FRAG_INFO:
    case REG_SPY_DATA:
        spy_read_rule(addr, rule);
        break;
    default:
        /* Head record words */
        rule->exact_bits = evb_model.settled ? 0xFFFFFFFFu : 0;
        break;
    }
}

static int rule_exact_flag(const read_rule *rule)
{
    if (rule->is_range) {
        return rule->lo == rule->hi;
    }
    return rule->exact_bits == 0xFFFFFFFFu;
}

int evb_model_reg_expect(int addr, int *value, int *exact)
{
    read_rule rule;

    read_rule_of((uint32_t)addr & 0xFFF, &rule);
    *value = rule.is_range ? (int)(uint32_t)rule.lo : (int)rule.value;
    *exact = rule_exact_flag(&rule);
    return rule.pslverr;
}

int evb_model_stat_expect(int addr, int *value, int *exact)
{
    return evb_model_reg_expect(addr, value, exact);
}

/* Range check with 32-bit wrap */
static int in_range(uint32_t value, long long lo, long long hi)
{
    uint32_t offset = value - (uint32_t)lo;

    if (hi - lo >= 0xFFFFFFFFLL) {
        return 1;
    }
    return (long long)offset <= hi - lo;
}

/* The three fragment counters of a port add up to the fragments sent to it */
static int check_port_total(int port)
{
    uint32_t sum;
    int counter;

    for (counter = 0; counter < STAT_PORT_COUNTERS; counter++) {
        if (counter != 2 && !evb_model.observed_valid[port][counter]) {
            return 0;
        }
    }
    sum = evb_model.observed[port][0] + evb_model.observed[port][1] + evb_model.observed[port][3];
    if (sum != (uint32_t)evb_model.stats.port_total[port]) {
        model_mismatch("port %d: accepted %u + dropped %u + framing errors %u is not the %lld "
                       "fragments sent",
                       port, evb_model.observed[port][0], evb_model.observed[port][1],
                       evb_model.observed[port][3], evb_model.stats.port_total[port]);
        return 1;
    }
    return 0;
}

int evb_model_check_read(int addr, int value)
{
    uint32_t address = (uint32_t)addr & 0xFFF;
    uint32_t data = (uint32_t)value;
    read_rule rule;
    int bad;

    read_rule_of(address, &rule);
    if (rule.is_range) {
        bad = !in_range(data, rule.lo, rule.hi);
        if (bad) {
            if (rule.hi == NEVER_CYCLE) {
                model_mismatch("read of 0x%03X gave %u, expected at least %lld", address, data,
                               rule.lo);
            } else {
                model_mismatch("read of 0x%03X gave %u, expected %lld to %lld", address, data,
                               rule.lo, rule.hi);
            }
        }
    } else {
        bad = ((data ^ rule.value) & rule.exact_bits) != 0;
        if (bad) {
            model_mismatch("read of 0x%03X gave 0x%08X, expected 0x%08X in bits 0x%08X", address,
                           data, rule.value, rule.exact_bits);
        }
    }
    if (bad || spy_fields_bad(address, data)) {
        return 1;
    }

    /* The two skip counters of a class add up to its chosen events that were
     * neither copied nor sent monitored */
    if (evb_model.settled && !evb_model.stats_dirty && monitor_counter(address) > 0) {
        int cls = (int)((address - REG_MONITOR_STAT_BASE) / MONITOR_STAT_STRIDE);
        int slot = monitor_counter(address) - 1;

        evb_model.observed_skips_valid[cls][slot] = 1;
        evb_model.observed_skips[cls][slot] = data;
        if (!evb_model.observed_skips_valid[cls][1 - slot]) {
            return 0;
        }

        /* Check each pair of reads once */
        evb_model.observed_skips_valid[cls][0] = 0;
        evb_model.observed_skips_valid[cls][1] = 0;
        if (!evb_model.monitor_stats_inexact &&
            evb_model.observed_skips[cls][0] + evb_model.observed_skips[cls][1] !=
                (uint32_t)evb_model.stats.skips_total[cls]) {
            model_mismatch("class %d: MON_SKIPS_QUEUE %u + MON_SKIPS_CHARGE %u is not the %lld "
                           "chosen events left after %lld copies and %lld monitored events",
                           cls, evb_model.observed_skips[cls][0], evb_model.observed_skips[cls][1],
                           evb_model.stats.skips_total[cls], evb_model.stat_copies[cls],
                           evb_model.stat_monitored[cls]);
            return 1;
        }
        return 0;
    }

    /* Record port counters for the total check */
    if (evb_model.settled && !evb_model.stats_dirty && address >= REG_PORT_STAT_BASE &&
        address < REG_PORT_STAT_BASE + MAX_PORTS * PORT_STAT_STRIDE) {
        int port = (int)((address - REG_PORT_STAT_BASE) / PORT_STAT_STRIDE);
        int counter = (int)((address - REG_PORT_STAT_BASE) % PORT_STAT_STRIDE) / 4;

        if (port < evb_model.num_ports) {
            evb_model.observed_valid[port][counter] = 1;
            evb_model.observed[port][counter] = data;
            return check_port_total(port);
        }
    }
    return 0;
}
