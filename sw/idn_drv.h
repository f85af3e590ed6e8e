/* idn_drv.h: a small driver for the Idaho-NFC controller: ring setup, submission and
 * completion reaping. Register access goes through two functions the platform supplies. */
#ifndef IDN_DRV_H
#define IDN_DRV_H

#include <stddef.h>
#include <stdint.h>
#include "idn_regs.h"

uint32_t idn_reg_read(uint32_t offset);
void     idn_reg_write(uint32_t offset, uint32_t value);

struct idn_ring {
  struct idn_desc *sq;       /* 64-byte aligned, 2^log2_size entries */
  struct idn_cpl  *cq;       /* 64-byte aligned, 2^log2_size entries, cleared */
  uint64_t         sq_bus;   /* bus addresses of the two rings */
  uint64_t         cq_bus;
  uint32_t         log2_size;
  uint32_t         sq_tail;
  uint32_t         cq_head;
  uint8_t          phase;    /* phase expected in the next completion */
  uint32_t         index;    /* ring number 0..3 */
};

void idn_ring_init(struct idn_ring *ring, uint32_t index, uint32_t weight);
int  idn_submit(struct idn_ring *ring, const struct idn_desc *desc);
int  idn_reap(struct idn_ring *ring, struct idn_cpl *out);
void idn_set_segment(struct idn_desc *desc, unsigned seg, uint64_t addr, uint32_t bytes);
void idn_enable(uint32_t coal_count, uint32_t coal_timeout);
/* Bandwidth regulator of ring index: rates in bytes per core cycle with 16 fraction bits,
 * bursts in bytes; a rate of zero with a zero burst leaves that bucket disabled. */
void idn_regulate(uint32_t index, uint32_t rd_rate, uint32_t rd_burst, uint32_t wr_rate,
                  uint32_t wr_burst);

#endif
