/* Omaha-RNIC reference driver (see omr_drv.h). Register offsets and structure layouts are the
 * specification's Register map and DRAM structures chapters; the scheduler, key unit and
 * completion unit register blocks are the offsets of their units' chapters.
 */
#include "omr_drv.h"

#include <string.h>

/* Unit block registers used here */
#define OMR_SCHED_QT_QID 0x040u
#define OMR_SCHED_QT_DATA 0x044u
#define OMR_SCHED_QT_CMD 0x048u
#define OMR_KTU_CMD 0x000u
#define OMR_KTU_ARG 0x004u
#define OMR_KTU_CMD_INVAL_KEY 1u
#define OMR_CQ_CMD 0x000u
#define OMR_CQ_NUM 0x004u
#define OMR_CQ_BASE_LO 0x008u
#define OMR_CQ_BASE_HI 0x00Cu
#define OMR_CQ_CFG 0x010u
#define OMR_CQ_PI 0x014u
#define OMR_CQ_CI 0x018u
#define OMR_CQ_CMD_CREATE 1u
#define OMR_STATUS_READY_POLLS 100000u

static void wr(struct omr_dev *dev, uint32_t addr, uint32_t value) {
  dev->regs[addr / 4u] = value;
}

static uint32_t rd(struct omr_dev *dev, uint32_t addr) { return dev->regs[addr / 4u]; }

/* Writes a field of up to 32 bits at bit offset off of a little-endian byte structure. */
static void put_bits(uint8_t *line, unsigned off, unsigned width, uint64_t value) {
  unsigned i;
  for (i = 0; i < width; i++) {
    unsigned bit = off + i;
    uint8_t mask = (uint8_t)(1u << (bit % 8u));
    if ((value >> i) & 1u) {
      line[bit / 8u] |= mask;
    } else {
      line[bit / 8u] &= (uint8_t)~mask;
    }
  }
}

int omr_init(struct omr_dev *dev, uint64_t local_mac, uint32_t local_ip, uint32_t key_count) {
  unsigned polls;
  if (rd(dev, OMR_RB_GLOBAL + OMR_R_ID) != OMR_ID_VALUE) return -1;
  for (polls = 0; (rd(dev, OMR_RB_GLOBAL + OMR_R_STATUS) & 1u) == 0; polls++) {
    if (polls == OMR_STATUS_READY_POLLS) return -2;
  }
  wr(dev, OMR_R_MAC_LO, (uint32_t)local_mac);
  wr(dev, OMR_R_MAC_HI, (uint32_t)(local_mac >> 32));
  wr(dev, OMR_R_IP, local_ip);
  wr(dev, OMR_R_CTX_BASE_LO, (uint32_t)dev->ctx_base);
  wr(dev, OMR_R_CTX_BASE_HI, (uint32_t)(dev->ctx_base >> 32));
  wr(dev, OMR_R_KEY_BASE_LO, (uint32_t)dev->key_base);
  wr(dev, OMR_R_KEY_BASE_HI, (uint32_t)(dev->key_base >> 32));
  wr(dev, OMR_R_KEY_COUNT, key_count);
  wr(dev, OMR_R_CTRL, 1u);
  return 0;
}

int omr_cq_create(struct omr_dev *dev, struct omr_cq *cq, uint16_t cqn, uint64_t base,
                  uint8_t log_size, uint8_t vector) {
  memset(dev->phys_to_virt(base), 0, (size_t)OMR_CQE_BYTES << log_size);
  wr(dev, OMR_RB_CQ + OMR_CQ_NUM, cqn);
  wr(dev, OMR_RB_CQ + OMR_CQ_BASE_LO, (uint32_t)base);
  wr(dev, OMR_RB_CQ + OMR_CQ_BASE_HI, (uint32_t)(base >> 32));
  wr(dev, OMR_RB_CQ + OMR_CQ_CFG, log_size | ((uint32_t)vector << 8) | (1u << 16));
  wr(dev, OMR_RB_CQ + OMR_CQ_PI, 0);
  wr(dev, OMR_RB_CQ + OMR_CQ_CI, 0);
  wr(dev, OMR_RB_CQ + OMR_CQ_CMD, OMR_CQ_CMD_CREATE);
  cq->cqn = cqn;
  cq->log_size = log_size;
  cq->base = base;
  cq->ci = 0;
  cq->phase = 1;
  return 0;
}

int omr_key_register(struct omr_dev *dev, uint32_t index, uint8_t tag,
                     const struct omr_key_entry *entry) {
  struct omr_key_entry *slot = dev->phys_to_virt(dev->key_base + (uint64_t)index * 32u);
  *slot = *entry;
  slot->tag = tag;
  wr(dev, OMR_RB_KTU + OMR_KTU_ARG, index);
  wr(dev, OMR_RB_KTU + OMR_KTU_CMD, OMR_KTU_CMD_INVAL_KEY);
  return 0;
}

/* Blocks of a WQE: the control block holds SGEs 0 and 1, each further block four SGEs. */
static unsigned wqe_blocks(unsigned nsge) { return nsge <= 2u ? 1u : 1u + (nsge - 2u + 3u) / 4u; }

/* RQ_STRIDE code: the block count of the largest receive WQE, rounded up to a power of two. */
static unsigned rq_stride_code(unsigned max_sge) {
  unsigned nblk = wqe_blocks(max_sge);
  return nblk <= 1u ? 0u : nblk <= 2u ? 1u : nblk <= 4u ? 2u : 3u;
}

int omr_qp_create(struct omr_dev *dev, struct omr_qp *qp, const struct omr_qp_attr *a) {
  uint8_t *line = dev->phys_to_virt(dev->ctx_base + (uint64_t)a->qid * OMR_CTX_BYTES);
  unsigned stride_code = rq_stride_code(a->rq_max_sge);
  if (a->rq_max_sge > OMR_WQE_MAX_SGE) return -1;
  if (a->rd_resp_depth > 16u || a->rd_req_depth > 16u) return -1;
  memset(line, 0, OMR_CTX_BYTES);
  put_bits(line, OMR_CX_ENABLE, 1, 1);
  put_bits(line, OMR_CX_SR_MODE, 1, a->sr_mode);
  put_bits(line, OMR_CX_MTU_CODE, 3, a->mtu_code);
  put_bits(line, OMR_CX_RQPN, 24, a->remote_qpn);
  /* A depth of 16 is written as 0 (the field's 4 bits; 0 means 16). */
  put_bits(line, OMR_CX_RD_REQ_DEPTH, 4, a->rd_req_depth & 0xFu);
  put_bits(line, OMR_CX_RD_RESP_DEPTH, 4, a->rd_resp_depth & 0xFu);
  put_bits(line, OMR_CX_PD, 16, a->pd);
  put_bits(line, OMR_CX_SQ_CQN, 16, a->sq_cqn);
  put_bits(line, OMR_CX_RQ_CQN, 16, a->rq_cqn);
  put_bits(line, OMR_CX_UDP_SPORT, 16, a->udp_sport);
  put_bits(line, OMR_CX_RIP, 32, a->remote_ip);
  put_bits(line, OMR_CX_RMAC, 32, a->remote_mac & 0xFFFFFFFFu);
  put_bits(line, OMR_CX_RMAC + 32, 16, a->remote_mac >> 32);
  put_bits(line, OMR_CX_WINDOW, 8, a->window);
  put_bits(line, OMR_CX_SQ_BASE, 32, a->sq_base & 0xFFFFFFFFu);
  put_bits(line, OMR_CX_SQ_BASE + 32, 16, a->sq_base >> 32);
  put_bits(line, OMR_CX_SQ_LOG, 5, a->sq_log);
  put_bits(line, OMR_CX_RQ_BASE, 32, a->rq_base & 0xFFFFFFFFu);
  put_bits(line, OMR_CX_RQ_BASE + 32, 16, a->rq_base >> 32);
  put_bits(line, OMR_CX_RQ_LOG, 5, a->rq_log);
  put_bits(line, OMR_CX_RQ_STRIDE, 2, stride_code);
  put_bits(line, OMR_CX_NPSN, 24, a->start_psn);
  put_bits(line, OMR_CX_UNA_PSN, 24, a->start_psn);
  put_bits(line, OMR_CX_EPSN, 24, a->start_psn);
  put_bits(line, OMR_CX_STATE, 8, OMR_QPS_READY);
  /* Drop any stale cached copy (the context line and the queue's descriptor cells), program
   * the scheduler entry, then accept packets. */
  wr(dev, OMR_R_QP_QID, a->qid);
  wr(dev, OMR_R_QP_CMD, OMR_QPC_INVAL);
  wr(dev, OMR_RB_SCHED + OMR_SCHED_QT_QID, a->qid);
  wr(dev, OMR_RB_SCHED + OMR_SCHED_QT_DATA,
     a->burst | ((uint32_t)(a->sched_class & 3u) << 8) | (1u << 16));
  wr(dev, OMR_RB_SCHED + OMR_SCHED_QT_CMD, 1u);
  wr(dev, OMR_R_QP_DATA, 1u);
  wr(dev, OMR_R_QP_CMD, OMR_QPC_ACCEPT);
  qp->qid = a->qid;
  qp->sq_base = a->sq_base;
  qp->sq_log = a->sq_log;
  qp->sq_pi = 0;
  qp->rq_base = a->rq_base;
  qp->rq_log = a->rq_log;
  qp->rq_stride = (uint8_t)(1u << stride_code);
  qp->rq_pi = 0;
  return 0;
}

static void write_wqe(struct omr_dev *dev, uint64_t base, uint8_t log, uint16_t idx,
                      const struct omr_wqe_ctrl *ctrl, const struct omr_sge *sge,
                      unsigned nsge, uint8_t first[OMR_BLK_BYTES]) {
  unsigned nblk = wqe_blocks(nsge);
  unsigned b;
  for (b = 0; b < nblk; b++) {
    uint16_t ring_idx = (uint16_t)((idx + b) & ((1u << log) - 1u));
    uint8_t *blk = dev->phys_to_virt(base + (uint64_t)ring_idx * OMR_BLK_BYTES);
    unsigned s;
    memset(blk, 0, OMR_BLK_BYTES);
    if (b == 0) {
      struct omr_wqe_ctrl c = *ctrl;
      c.nsge = (uint8_t)nsge;
      memset(c.sge, 0, sizeof(c.sge));
      for (s = 0; s < 2u && s < nsge; s++) c.sge[s] = sge[s];
      memcpy(blk, &c, sizeof(c));
      if (first) memcpy(first, blk, OMR_BLK_BYTES);
    } else {
      for (s = 0; s < 4u; s++) {
        unsigned k = 2u + (b - 1u) * 4u + s;
        if (k < nsge) memcpy(blk + 16u * s, &sge[k], sizeof(sge[k]));
      }
    }
  }
}

int omr_post_send(struct omr_dev *dev, struct omr_qp *qp, const struct omr_wqe_ctrl *ctrl,
                  const struct omr_sge *sge, unsigned nsge, int push) {
  uint8_t first[OMR_BLK_BYTES];
  uint32_t win = OMR_RB_PUSH + qp->qid * OMR_PUSH_STRIDE;
  unsigned w;
  if (nsge > OMR_WQE_MAX_SGE) return -1;
  write_wqe(dev, qp->sq_base, qp->sq_log, qp->sq_pi, ctrl, sge, nsge, first);
  /* The DRAM copy is written first; the pushed block only saves the refill. */
  if (push) {
    for (w = 0; w < OMR_BLK_BYTES / 4u; w++) {
      uint32_t word;
      memcpy(&word, first + 4u * w, 4u);
      wr(dev, win + 4u * w, word);
    }
    wr(dev, win + OMR_PUSH_IDX_OFF, qp->sq_pi);
  }
  qp->sq_pi = (uint16_t)(qp->sq_pi + wqe_blocks(nsge));
  wr(dev, OMR_RB_SQDB + qp->qid * 4u, qp->sq_pi);
  return 0;
}

int omr_post_recv(struct omr_dev *dev, struct omr_qp *qp, uint64_t wrid,
                  const struct omr_sge *sge, unsigned nsge) {
  struct omr_wqe_ctrl ctrl;
  if (nsge > OMR_WQE_MAX_SGE || wqe_blocks(nsge) > qp->rq_stride) return -1;
  memset(&ctrl, 0, sizeof(ctrl));
  ctrl.opcode = OMR_WOP_RECV;
  ctrl.wrid = wrid;
  write_wqe(dev, qp->rq_base, qp->rq_log, qp->rq_pi, &ctrl, sge, nsge, NULL);
  /* Receive WQEs sit at the queue's stride, whatever their own block count. */
  qp->rq_pi = (uint16_t)(qp->rq_pi + qp->rq_stride);
  wr(dev, OMR_RB_RQDB + qp->qid * 4u, qp->rq_pi);
  return 0;
}

int omr_poll_cq(struct omr_dev *dev, struct omr_cq *cq, struct omr_cqe *cqe) {
  uint16_t slot = (uint16_t)(cq->ci & ((1u << cq->log_size) - 1u));
  volatile struct omr_cqe *entry =
      dev->phys_to_virt(cq->base + (uint64_t)slot * OMR_CQE_BYTES);
  if (((entry->phase >> 7) & 1u) != cq->phase) return 0;
  *cqe = *(const struct omr_cqe *)entry;
  cq->ci = (uint16_t)(cq->ci + 1u);
  if ((cq->ci & ((1u << cq->log_size) - 1u)) == 0) cq->phase ^= 1u;
  wr(dev, OMR_RB_CQDB + cq->cqn * 8u, cq->ci);
  return 1;
}
