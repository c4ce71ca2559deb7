/* Brandenburg-EVB reference model */

#ifndef EVB_MODEL_H
#define EVB_MODEL_H

#include <stdint.h>

#ifdef __cplusplus
extern "C" {
#endif

/* Setup and reset */
void evb_model_init(int num_ports, int num_dests, int num_cells, int num_handles);
void evb_model_reset(void);

/*
 * Register port. accepted is 0 when the write returned pslverr, and cycle is
 * the cycle of the access phase. evb_model_reg_write returns 1 for an accepted
 * shadowed write, which waits for evb_model_drained with a later cycle.
 * evb_model_reg_expect returns the expected pslverr of a read: 0 for a listed
 * address and 1 for an address that is not listed. exact = 0 means the value
 * depends on timing. value is then the smallest count allowed, or for a status
 * register the value of the bits that are known.
 */
int evb_model_reg_write(int addr, int data, int strobe, int accepted, long long cycle);
void evb_model_drained(long long cycle);
int evb_model_reg_expect(int addr, int *value, int *exact);

/* Read check of any register or counter, exact or within the allowed range.
 * Returns 0 when the read value is allowed. */
int evb_model_check_read(int addr, int value);

/* Traffic, one call per transfer */
void evb_model_accept(long long word, long long cycle);
void evb_model_fragment_words(int port, const uint32_t *words, int count,
                              long long first_cycle, long long last_cycle);

/* Input timing. The transfer cycle of word 2 of the port's next fragment, a
 * run of cycles in which the port's tready was low, and the cycle, in
 * testbench time, in which the next error record was queued. */
void evb_model_fragment_header(int port, long long word2_cycle);
void evb_model_port_stall(int port, long long first_cycle, long long last_cycle);
void evb_model_record_cycle(long long cycle);

/*
 * Memory fault injected into the stored fragment of a port and event: kind 1
 * a corrected single-bit error in a data word, kind 2 a double-bit error that
 * turns payload word position into its value XOR mask, kind 3 a double-bit
 * error in the link that leaves cell position, the cells of a fragment
 * counted from 0 in arrival order, and kind 4 a corrected error in that link.
 * Kinds 1 and 4 differ only in a copied event, whose freeing reads the links
 * once more. A fault reported after the first send of a copied event is met
 * only by the later reads. Returns 0 when the fragment is known and still
 * stored.
 */
int evb_model_memory_fault(int kind, int port, int event_id, int position, int mask);

/* Output, 8 words per beat, keep[b] is tkeep of beat b. Returns 0 if allowed. */
int evb_model_event_words(int dest, const uint32_t *words, const uint32_t *keep,
                          int beats, long long first_cycle, long long last_cycle);
int evb_model_error_record(int w0, int w1, int w2, int w3);

/* Call once the block is drained and every record has been popped.
 * Returns the mismatches since init. */
int evb_model_finish(void);
const char *evb_model_message(void);

/* Statistics counter after evb_model_finish; returns pslverr as reg_expect */
int evb_model_stat_expect(int addr, int *value, int *exact);

/*
 * Spy. A completed register read, with pslverr in error, and the FROZEN bit
 * of SPY_STATUS each time the testbench sees it change.
 */
void evb_model_reg_read(int addr, int value, int error);
void evb_model_spy_frozen(int frozen);

/*
 * Expected content of an event that the model holds or has sent as one of
 * the last 256 primaries, newest of its ID first. Each returns 1 when it has
 * an answer and 0 otherwise, with the register values that the spy shows.
 * evb_model_spy_word sets fault to 1 for a word in a cell with an
 * uncorrectable data error and 2 for a word behind a broken chain link.
 * evb_model_spy_match tells whether the event matches an arming by mode.
 */
int evb_model_spy_event(int event_id, int *info, int *ports);
int evb_model_spy_frag(int event_id, int port, int *len_word, int *info_word);
int evb_model_spy_word(int event_id, int port, int word, int *value, int *fault);
int evb_model_spy_match(int mode, int match, int event_id);

/* Earliest cycle at which the deadline of an open event fell, -1 if unknown */
long long evb_model_event_deadline(int event_id, int cls);

/* Stimulus helpers */
uint32_t evb_model_crc32_words(const uint32_t *words, int count);
int evb_model_header_check(int w0, int w1, int w2);

/* DPI entry points for the open arrays of the testbench */
#ifndef EVB_MODEL_NO_DPI
#include "svdpi.h"
void evb_model_fragment(int port, const svOpenArrayHandle words, int count,
                        long long first_cycle, long long last_cycle);
int evb_model_event(int dest, const svOpenArrayHandle words, const svOpenArrayHandle keep,
                    int beats, long long first_cycle, long long last_cycle);
int evb_model_crc32(const svOpenArrayHandle words, int count);
#endif

#ifdef __cplusplus
}
#endif

#endif
