/* Self-test of the reference model: one function through queue setup, reads, a write and errors */
#include <stdio.h>
#include <string.h>

#include "bnv_model.h"

#define ASQ_BASE 0x10000ull
#define ACQ_BASE 0x11000ull
#define IOCQ1_BASE 0x20000ull
#define IOSQ1_BASE 0x21000ull
#define IOCQ2_BASE 0x22000ull
#define IOSQ2_BASE 0x23000ull
#define MSI_ADDR0 0xfee00000ull
#define MSI_ADDR1 0xfee01000ull
#define MPS_BYTES 256u

static int failures;
static int injected;

/* Translated address = untranslated + this offset when ATS is on in a scenario, else 0 */
static unsigned long long ats_offset;

static unsigned long long xlate(unsigned long long addr) { return addr + ats_offset; }

static void map_range(int func, unsigned long long addr, unsigned long long len) {
  unsigned long long page;
  if (!ats_offset) return;
  for (page = addr >> 12; page <= (addr + len - 1) >> 12; page++)
    bnv_model_ats_map(func, page, page + (ats_offset >> 12), 1, 1);
}

static void expect_ok(int rc, const char *what) {
  if (rc != 0) {
    printf("test_model: FAIL: correct traffic rejected: %s\n", what);
    failures++;
  }
}

static void expect_reject(int rc, const char *what) {
  injected++;
  if (rc == 0) {
    printf("test_model: FAIL: wrong traffic accepted: %s\n", what);
    failures++;
  } else {
    printf("test_model: rejected as intended: %s\n", what);
  }
}

/* Host side */

static void host_write_bytes(unsigned long long addr, const unsigned char *bytes, unsigned len) {
  unsigned i;
  for (i = 0; i < len; i += 4) {
    unsigned value = (unsigned)bytes[i] | ((unsigned)bytes[i + 1] << 8) |
                     ((unsigned)bytes[i + 2] << 16) | ((unsigned)bytes[i + 3] << 24);
    bnv_model_host_mem_write(0, addr + i, value);
  }
}

static void host_write_qword_f(int func, unsigned long long addr, unsigned long long value) {
  bnv_model_host_mem_write(func, addr, (unsigned)value);
  bnv_model_host_mem_write(func, addr + 4, (unsigned)(value >> 32));
}

static void host_write_qword(unsigned long long addr, unsigned long long value) {
  host_write_qword_f(0, addr, value);
}

static void post_sqe(unsigned long long sq_base, unsigned slot, const uint32_t *sqe) {
  unsigned i;
  for (i = 0; i < 16; i++) bnv_model_host_mem_write(0, sq_base + slot * 64u + i * 4u, sqe[i]);
}

static void make_sqe(uint32_t *sqe, unsigned opcode, unsigned cid, unsigned long long prp1,
                     unsigned long long prp2, unsigned cdw10, unsigned cdw11) {
  memset(sqe, 0, 16 * sizeof(uint32_t));
  sqe[0] = opcode | (cid << 16);
  sqe[1] = 1;
  sqe[6] = (uint32_t)prp1;
  sqe[7] = (uint32_t)(prp1 >> 32);
  sqe[8] = (uint32_t)prp2;
  sqe[9] = (uint32_t)(prp2 >> 32);
  sqe[10] = cdw10;
  sqe[11] = cdw11;
}

static void mmio32(int func, unsigned offset, unsigned value) {
  unsigned qword = offset & ~7u;
  unsigned long long data = (unsigned long long)value << (8 * (offset & 4u));
  int enables = (offset & 4u) ? 0xf0 : 0x0f;
  expect_ok(bnv_model_mmio_write(func, (int)qword, data, enables), "MMIO write");
}

static int read_csts(int func, unsigned value) {
  return bnv_model_mmio_read(func, 0x18, 0xf0, (unsigned long long)value << 32);
}

/* Block side */

static int cqe(int func, unsigned long long cq_base, unsigned slot, unsigned dw0, unsigned dw1,
               unsigned sqid, unsigned sqhd, unsigned status, unsigned phase, unsigned cid) {
  unsigned data[1024];
  memset(data, 0, sizeof(data));
  data[0] = dw0;
  data[1] = dw1;
  data[2] = (sqid << 16) | sqhd;
  data[3] = (status << 17) | (phase << 16) | cid;
  return bnv_model_tx_mwr(func, xlate(cq_base + slot * 16u), ats_offset != 0, 4, data);
}

static int msi(int func, unsigned long long addr, unsigned value) {
  unsigned data[1024];
  memset(data, 0, sizeof(data));
  data[0] = value;
  return bnv_model_tx_mwr(func, addr, 0, 1, data);
}

static unsigned char pattern(unsigned seed, unsigned i) {
  return (unsigned char)((i * 7u + seed * 13u + (i >> 8)) & 0xffu);
}

/* Fill the back-end buffer as the back-end model would */
static void buffer_fill(unsigned buf_addr, unsigned len, unsigned seed) {
  uint32_t line[16];
  unsigned pos;
  for (pos = 0; pos < len; pos += 64) {
    unsigned i;
    for (i = 0; i < 16; i++)
      line[i] = (uint32_t)pattern(seed, pos + i * 4) | ((uint32_t)pattern(seed, pos + i * 4 + 1) << 8) |
                ((uint32_t)pattern(seed, pos + i * 4 + 2) << 16) |
                ((uint32_t)pattern(seed, pos + i * 4 + 3) << 24);
    bnv_model_buf_write(buf_addr + pos, line, ~0ull);
  }
}

/* Controller-to-host data for command bytes [first, first+len) landing at host, as MWr at MPS */
static void c2h_data(int func, unsigned long long host, unsigned first, unsigned len, unsigned seed,
                     int corrupt_at) {
  unsigned done = 0;
  while (done < len) {
    unsigned data[1024];
    unsigned chunk = len - done;
    unsigned long long addr = host + done;
    unsigned i;
    int bad = 0;
    if (chunk > MPS_BYTES) chunk = MPS_BYTES;
    if (chunk > 0x1000u - (unsigned)(addr & 0xfffu)) chunk = 0x1000u - (unsigned)(addr & 0xfffu);
    memset(data, 0, sizeof(data));
    for (i = 0; i < chunk; i++) {
      unsigned char byte = pattern(seed, first + done + i);
      if ((int)(first + done + i) == corrupt_at) {
        byte ^= 0x5a;
        bad = 1;
      }
      data[i / 4] |= (unsigned)byte << (8 * (i % 4));
    }
    if (bad)
      expect_reject(bnv_model_tx_mwr(func, addr, 0, (int)(chunk / 4), data), "one wrong data byte");
    else
      expect_ok(bnv_model_tx_mwr(func, addr, 0, (int)(chunk / 4), data), "data MWr");
    done += chunk;
  }
}

static void scenario_basic(void) {
  uint32_t sqe[16];
  unsigned char bytes[4096];
  unsigned i;

  bnv_model_reset(4, 16);
  bnv_model_fn_sideband(0, 1, 1, 1, 0, 1, 2, 0);

  /* MSI-X vectors 0 and 1 */
  mmio32(0, 0x4000, (unsigned)MSI_ADDR0);
  mmio32(0, 0x4004, 0);
  mmio32(0, 0x4008, 0x40);
  mmio32(0, 0x400c, 0);
  mmio32(0, 0x4010, (unsigned)MSI_ADDR1);
  mmio32(0, 0x4014, 0);
  mmio32(0, 0x4018, 0x41);
  mmio32(0, 0x401c, 0);
  expect_ok(bnv_model_mmio_read(0, 0x4008, 0x0f, 0x40), "MSI-X data readback");

  /* Enable with 4-entry admin queues */
  mmio32(0, 0x24, (3u << 16) | 3u);
  mmio32(0, 0x28, (unsigned)ASQ_BASE);
  mmio32(0, 0x2c, 0);
  mmio32(0, 0x30, (unsigned)ACQ_BASE);
  mmio32(0, 0x34, 0);
  mmio32(0, 0x14, 1u | (6u << 16) | (4u << 20));
  expect_ok(bnv_model_mmio_read(0, 0x08, 0x0f, 0x00020400), "VS");
  expect_ok(bnv_model_mmio_read(0, 0x00, 0xff, 0x004000202803ffffull), "CAP");
  expect_ok(read_csts(0, 0), "CSTS before ready");
  expect_ok(read_csts(0, 1), "CSTS ready");
  expect_reject(read_csts(0, 0), "CSTS back to not ready");

  /* Create CQ 1 (16 entries, vector 1), SQ 1 on it, CQ 2 (2 entries, vector 1), SQ 2 on it */
  make_sqe(sqe, 0x05, 1, IOCQ1_BASE, 0, (15u << 16) | 1u, (1u << 16) | 3u);
  post_sqe(ASQ_BASE, 0, sqe);
  make_sqe(sqe, 0x01, 2, IOSQ1_BASE, 0, (15u << 16) | 1u, (1u << 16) | 1u);
  post_sqe(ASQ_BASE, 1, sqe);
  make_sqe(sqe, 0x05, 3, IOCQ2_BASE, 0, (1u << 16) | 2u, (1u << 16) | 3u);
  post_sqe(ASQ_BASE, 2, sqe);
  mmio32(0, 0x1000, 3);
  expect_reject(cqe(0, ACQ_BASE, 0, 0, 0, 0, 1, 0, 1, 1), "CQE before its SQE was fetched");
  expect_ok(bnv_model_tx_mrd(0, ASQ_BASE, 0, 192, 0), "admin fetch of 3");
  expect_ok(cqe(0, ACQ_BASE, 1, 0, 0, 0, 2, 0, 1, 1), "create CQ 1 CQE");
  expect_ok(msi(0, MSI_ADDR0, 0x40), "admin MSI-X");
  expect_ok(cqe(0, ACQ_BASE, 2, 0, 0, 0, 3, 0, 1, 2), "create SQ 1 CQE");
  expect_ok(msi(0, MSI_ADDR0, 0x40), "admin MSI-X");
  mmio32(0, 0x1004, 3);
  expect_ok(cqe(0, ACQ_BASE, 3, 0, 0, 0, 3, 0, 1, 3), "create CQ 2 CQE");
  expect_ok(msi(0, MSI_ADDR0, 0x40), "admin MSI-X");
  expect_reject(msi(0, MSI_ADDR0, 0x40), "MSI-X with no CQE pending");
  mmio32(0, 0x1004, 0);

  /* SQ 2 on CQ 2, and an invalid Create SQ (CQ 3 does not exist) */
  make_sqe(sqe, 0x01, 4, IOSQ2_BASE, 0, (3u << 16) | 2u, (2u << 16) | 1u);
  post_sqe(ASQ_BASE, 3, sqe);
  make_sqe(sqe, 0x01, 5, 0x24000, 0, (3u << 16) | 3u, (3u << 16) | 1u);
  post_sqe(ASQ_BASE, 0, sqe);
  mmio32(0, 0x1000, 1);
  expect_ok(bnv_model_tx_mrd(0, ASQ_BASE + 3 * 64, 0, 64, 1), "admin fetch at ring end");
  expect_ok(bnv_model_tx_mrd(0, ASQ_BASE, 0, 64, 2), "admin fetch after wrap");
  expect_ok(cqe(0, ACQ_BASE, 0, 0, 0, 0, 1, 0, 0, 4), "create SQ 2 CQE after wrap");
  expect_ok(msi(0, MSI_ADDR0, 0x40), "admin MSI-X");
  expect_reject(cqe(0, ACQ_BASE, 1, 0, 0, 0, 1, 0x4101, 0, 5), "invalid create with wrong status");
  expect_ok(msi(0, MSI_ADDR0, 0x40), "admin MSI-X");
  mmio32(0, 0x1004, 2);

  /* 4 KiB read with PRP1 at offset 0x800 and PRP2 as a data pointer */
  make_sqe(sqe, 0x02, 0x10, 0x101800ull, 0x205000ull, 0, 0);
  post_sqe(IOSQ1_BASE, 0, sqe);
  mmio32(0, 0x1008, 1);
  expect_ok(bnv_model_tx_mrd(0, IOSQ1_BASE, 0, 64, 3), "I/O fetch");
  sqe[12] ^= 1;
  expect_reject(bnv_model_be_command(5, 0, 1, sqe), "COMMAND with a changed dword");
  sqe[12] ^= 1;
  expect_ok(bnv_model_be_command(5, 0, 1, sqe), "COMMAND");
  buffer_fill(0x8000, 4096, 1);
  expect_ok(bnv_model_be_xfer(5, 0, 0, 4096, 4096, 0x8000), "XFER 4 KiB");
  expect_ok(bnv_model_axi_read(0x8000, 64), "AXI read");
  expect_reject(bnv_model_axi_read(0x9000, 1), "AXI read outside the transfer");
  c2h_data(0, 0x101800ull, 0, 0x800, 1, -1);
  c2h_data(0, 0x205000ull, 0x800, 0x800, 1, 0xabc);
  expect_ok(bnv_model_be_xfer_done(5, 0), "XFER_DONE");
  expect_ok(bnv_model_be_complete(5, 0, 0x11, 0x22), "COMPLETE");
  expect_ok(cqe(0, IOCQ1_BASE, 0, 0x11, 0x22, 1, 1, 0, 1, 0x10), "4 KiB read CQE");
  expect_ok(msi(0, MSI_ADDR1, 0x41), "I/O MSI-X");

  /* 16 KiB read, PRP1 offset 0x200, list pointer with offset chaining to a second list page */
  host_write_qword(0x300ff0ull, 0x510000ull);
  host_write_qword(0x300ff8ull, 0x400000ull);
  host_write_qword(0x400000ull, 0x520000ull);
  host_write_qword(0x400008ull, 0x530000ull);
  host_write_qword(0x400010ull, 0x540000ull);
  make_sqe(sqe, 0x02, 0x11, 0x110200ull, 0x300ff0ull, 0, 0);
  post_sqe(IOSQ1_BASE, 1, sqe);
  make_sqe(sqe, 0x00, 0x12, 0, 0, 0, 0);
  post_sqe(IOSQ1_BASE, 2, sqe);
  mmio32(0, 0x1008, 3);
  expect_ok(bnv_model_tx_mrd(0, IOSQ1_BASE + 64, 0, 128, 4), "I/O fetch of 2");
  make_sqe(sqe, 0x02, 0x11, 0x110200ull, 0x300ff0ull, 0, 0);
  expect_ok(bnv_model_be_command(6, 0, 1, sqe), "COMMAND 16 KiB");
  expect_reject(bnv_model_be_command(6, 0, 1, sqe), "COMMAND on a busy tag");
  buffer_fill(0xa000, 16384, 2);
  expect_ok(bnv_model_be_xfer(6, 0, 0, 8192, 16384, 0xa000), "XFER first half");
  expect_ok(bnv_model_tx_mrd(0, 0x300ff0ull, 0, 16, 64), "list read, first page");
  expect_reject(bnv_model_tx_mrd(0, 0x300fe8ull, 0, 8, 65), "list read before the list");
  c2h_data(0, 0x110200ull, 0, 0xe00, 2, -1);
  c2h_data(0, 0x510000ull, 0xe00, 0x1000, 2, -1);
  c2h_data(0, 0x520000ull, 0x1e00, 0x200, 2, -1);
  expect_ok(bnv_model_be_xfer_done(6, 0), "XFER_DONE first half");
  expect_ok(bnv_model_be_xfer(6, 0, 8192, 8192, 16384, 0xc000), "XFER second half");
  expect_ok(bnv_model_tx_mrd(0, 0x400000ull, 0, 24, 65), "list read, chained page");
  c2h_data(0, 0x540000ull, 0x3e00, 0x200, 2, -1);
  c2h_data(0, 0x520000ull + 0x200, 0x2000, 0xe00, 2, -1);
  c2h_data(0, 0x530000ull, 0x2e00, 0x1000, 2, -1);
  expect_ok(bnv_model_be_xfer_done(6, 0), "XFER_DONE second half");
  expect_ok(bnv_model_be_complete(6, 0, 0, 0), "COMPLETE 16 KiB");

  /* Flush completes ahead of the 16 KiB read */
  make_sqe(sqe, 0x00, 0x12, 0, 0, 0, 0);
  expect_ok(bnv_model_be_command(7, 0, 1, sqe), "COMMAND flush");
  expect_ok(bnv_model_be_complete(7, 0, 0, 0), "COMPLETE flush");
  expect_ok(cqe(0, IOCQ1_BASE, 1, 0, 0, 1, 3, 0, 1, 0x12), "flush CQE");
  expect_ok(msi(0, MSI_ADDR1, 0x41), "I/O MSI-X");
  expect_ok(cqe(0, IOCQ1_BASE, 2, 0, 0, 1, 3, 0, 1, 0x11), "16 KiB read CQE");
  expect_ok(msi(0, MSI_ADDR1, 0x41), "I/O MSI-X");

  /* 4 KiB write, host to controller, then a CQE whose SQHD moves backwards */
  for (i = 0; i < 4096; i++) bytes[i] = pattern(3, i);
  host_write_bytes(0x600000ull, bytes, 4096);
  make_sqe(sqe, 0x01, 0x13, 0x600000ull, 0, 0, 0);
  post_sqe(IOSQ1_BASE, 3, sqe);
  mmio32(0, 0x1008, 4);
  expect_ok(bnv_model_tx_mrd(0, IOSQ1_BASE + 3 * 64, 0, 64, 5), "I/O fetch write");
  expect_ok(bnv_model_be_command(8, 0, 1, sqe), "COMMAND write");
  expect_ok(bnv_model_be_xfer(8, 1, 0, 4096, 4096, 0x20000), "XFER to controller");
  for (i = 0; i < 8; i++)
    expect_ok(bnv_model_tx_mrd(0, 0x600000ull + i * 512u, 0, 512, 96 + (int)i), "data MRd");
  expect_reject(bnv_model_tx_mrd(0, 0x600000ull, 0, 64, 120), "data MRd read twice");
  for (i = 0; i < 4096; i += 64) {
    uint32_t line[16];
    unsigned k;
    for (k = 0; k < 16; k++)
      line[k] = (uint32_t)bytes[i + 4 * k] | ((uint32_t)bytes[i + 4 * k + 1] << 8) |
                ((uint32_t)bytes[i + 4 * k + 2] << 16) | ((uint32_t)bytes[i + 4 * k + 3] << 24);
    if (i == 1024) {
      line[3] ^= 0x100;
      expect_reject(bnv_model_axi_write(0x20000u + i, line, ~0ull), "AXI write with a wrong byte");
    } else {
      expect_ok(bnv_model_axi_write(0x20000u + i, line, ~0ull), "AXI write");
    }
  }
  expect_ok(bnv_model_be_xfer_done(8, 0), "XFER_DONE to controller");
  expect_ok(bnv_model_be_complete(8, 0, 0, 0), "COMPLETE write");
  expect_reject(cqe(0, IOCQ1_BASE, 3, 0, 0, 1, 2, 0, 1, 0x13), "SQHD moving backwards");
  expect_ok(msi(0, MSI_ADDR1, 0x41), "I/O MSI-X");

  /* Wrong phase */
  make_sqe(sqe, 0x00, 0x15, 0, 0, 0, 0);
  post_sqe(IOSQ1_BASE, 4, sqe);
  mmio32(0, 0x1008, 5);
  expect_ok(bnv_model_tx_mrd(0, IOSQ1_BASE + 4 * 64, 0, 64, 6), "I/O fetch flush");
  expect_ok(bnv_model_be_command(9, 0, 1, sqe), "COMMAND flush 2");
  expect_ok(bnv_model_be_complete(9, 0, 0, 0), "COMPLETE flush 2");
  expect_reject(cqe(0, IOCQ1_BASE, 4, 0, 0, 1, 5, 0, 0, 0x15), "wrong phase");
  expect_ok(msi(0, MSI_ADDR1, 0x41), "I/O MSI-X");

  /* CQE ahead of its data */
  make_sqe(sqe, 0x02, 0x16, 0x700000ull, 0, 0, 0);
  post_sqe(IOSQ1_BASE, 5, sqe);
  mmio32(0, 0x1008, 6);
  expect_ok(bnv_model_tx_mrd(0, IOSQ1_BASE + 5 * 64, 0, 64, 7), "I/O fetch read 3");
  expect_ok(bnv_model_be_command(10, 0, 1, sqe), "COMMAND read 3");
  buffer_fill(0x30000, 4096, 4);
  expect_ok(bnv_model_be_xfer(10, 0, 0, 4096, 4096, 0x30000), "XFER read 3");
  c2h_data(0, 0x700000ull, 0, 0x800, 4, -1);
  expect_ok(bnv_model_be_xfer_done(10, 0), "XFER_DONE read 3");
  expect_ok(bnv_model_be_complete(10, 0, 0, 0), "COMPLETE read 3");
  expect_reject(cqe(0, IOCQ1_BASE, 5, 0, 0, 1, 6, 0, 1, 0x16), "CQE ahead of its data");
  expect_ok(msi(0, MSI_ADDR1, 0x41), "I/O MSI-X");
  mmio32(0, 0x100c, 6);

  /* Two commands on SQ 2 into the 2-entry CQ 2, the host never frees it */
  make_sqe(sqe, 0x00, 0x20, 0, 0, 0, 0);
  post_sqe(IOSQ2_BASE, 0, sqe);
  make_sqe(sqe, 0x00, 0x21, 0, 0, 0, 0);
  post_sqe(IOSQ2_BASE, 1, sqe);
  mmio32(0, 0x1010, 2);
  expect_ok(bnv_model_tx_mrd(0, IOSQ2_BASE, 0, 128, 8), "SQ 2 fetch");
  make_sqe(sqe, 0x00, 0x20, 0, 0, 0, 0);
  expect_ok(bnv_model_be_command(11, 0, 2, sqe), "COMMAND SQ 2 first");
  make_sqe(sqe, 0x00, 0x21, 0, 0, 0, 0);
  expect_ok(bnv_model_be_command(12, 0, 2, sqe), "COMMAND SQ 2 second");
  expect_ok(bnv_model_be_complete(11, 0, 0, 0), "COMPLETE SQ 2 first");
  expect_ok(bnv_model_be_complete(12, 0, 0, 0), "COMPLETE SQ 2 second");
  expect_ok(cqe(0, IOCQ2_BASE, 0, 0, 0, 2, 2, 0, 1, 0x20), "CQ 2 first CQE");
  expect_ok(msi(0, MSI_ADDR1, 0x41), "CQ 2 MSI-X");
  expect_reject(cqe(0, IOCQ2_BASE, 1, 0, 0, 2, 2, 0, 1, 0x21), "CQE into a full CQ");
  expect_ok(msi(0, MSI_ADDR1, 0x41), "CQ 2 MSI-X");

  /* Stray traffic */
  {
    unsigned data[1024];
    memset(data, 0, sizeof(data));
    expect_reject(bnv_model_tx_mwr(0, 0x700000ull, 0, 16, data), "MWr to an unexpected address");
    expect_reject(bnv_model_tx_mwr(1, 0x101800ull, 0, 4, data), "MWr by another function");
  }
  expect_reject(bnv_model_be_complete(13, 0, 0, 0), "COMPLETE for a free tag");

  /* Final accounting: nothing may be missing */
  expect_ok(bnv_model_final_check(), "final check");
  if (bnv_model_error_count() != injected) {
    printf("test_model: FAIL: model counted %d errors for %d injected\n", bnv_model_error_count(),
           injected);
    failures++;
  }

  /* A lost CQE must be caught at the end */
  make_sqe(sqe, 0x00, 0x14, 0, 0, 0, 0);
  post_sqe(IOSQ1_BASE, 6, sqe);
  mmio32(0, 0x1008, 7);
  expect_ok(bnv_model_tx_mrd(0, IOSQ1_BASE + 6 * 64, 0, 64, 9), "fetch of the lost command");
  expect_ok(bnv_model_be_command(14, 0, 1, sqe), "COMMAND lost");
  expect_ok(bnv_model_be_complete(14, 0, 0, 0), "COMPLETE lost");
  expect_reject(bnv_model_final_check(), "final check with a CQE missing");
}

/* Host view of one queue */
typedef struct host_queue {
  unsigned long long base;
  unsigned entries;
  unsigned tail;
  unsigned fetched;
  int phase;
} host_queue;

static void queue_init(host_queue *queue, unsigned long long base, unsigned entries) {
  queue->base = base;
  queue->entries = entries;
  queue->tail = 0;
  queue->fetched = 0;
  queue->phase = 1;
}

static void sq_post(int func, host_queue *sq, const uint32_t *sqe) {
  unsigned i;
  for (i = 0; i < 16; i++)
    bnv_model_host_mem_write(func, sq->base + sq->tail * 64u + i * 4u, sqe[i]);
  sq->tail = (sq->tail + 1) % sq->entries;
}

static void sq_ring(int func, unsigned qid, const host_queue *sq) {
  mmio32(func, 0x1000 + 8 * qid, sq->tail);
}

static int sq_fetch(int func, host_queue *sq, unsigned count, int tag) {
  int rc = bnv_model_tx_mrd(func, xlate(sq->base + sq->fetched * 64u), ats_offset != 0,
                            (int)count * 64, tag);
  sq->fetched = (sq->fetched + count) % sq->entries;
  return rc;
}

static int cq_put(int func, host_queue *cq, unsigned dw0, unsigned sqid, unsigned sqhd,
                  unsigned status, unsigned cid) {
  int rc = cqe(func, cq->base, cq->tail, dw0, 0, sqid, sqhd, status, (unsigned)cq->phase, cid);
  cq->tail = (cq->tail + 1) % cq->entries;
  if (cq->tail == 0) cq->phase ^= 1;
  return rc;
}

static void cq_release(int func, unsigned qid, const host_queue *cq) {
  mmio32(func, 0x1004 + 8 * qid, cq->tail);
}

static unsigned msi_data(int func, unsigned vector) { return 0x40u + 0x10u * (unsigned)func + vector; }

static void enable_function(int func, host_queue *asq, host_queue *acq) {
  unsigned v;
  bnv_model_fn_sideband(func, 1, 1, 1, 0, 1, 2, 0);
  for (v = 0; v < 2; v++) {
    mmio32(func, 0x4000 + 16 * v, (unsigned)(MSI_ADDR0 + 0x1000 * v));
    mmio32(func, 0x4004 + 16 * v, 0);
    mmio32(func, 0x4008 + 16 * v, msi_data(func, v));
    mmio32(func, 0x400c + 16 * v, 0);
  }
  queue_init(asq, ASQ_BASE, 8);
  queue_init(acq, ACQ_BASE, 8);
  mmio32(func, 0x24, (7u << 16) | 7u);
  mmio32(func, 0x28, (unsigned)ASQ_BASE);
  mmio32(func, 0x30, (unsigned)ACQ_BASE);
  mmio32(func, 0x14, 1u | (6u << 16) | (4u << 20));
  expect_ok(read_csts(func, 1), "CSTS ready");
}

/* Run one hardware admin command through fetch and CQE */
static void admin_hw(int func, host_queue *asq, host_queue *acq, const uint32_t *sqe, unsigned status,
                     int tag) {
  sq_post(func, asq, sqe);
  sq_ring(func, 0, asq);
  expect_ok(sq_fetch(func, asq, 1, tag), "admin fetch");
  expect_ok(cq_put(func, acq, 0, 0, asq->fetched, status, sqe[0] >> 16), "admin CQE");
  expect_ok(msi(func, MSI_ADDR0, msi_data(func, 0)), "admin MSI-X");
  cq_release(func, 0, acq);
}

static void create_pair(int func, host_queue *asq, host_queue *acq, host_queue *sq, host_queue *cq,
                        unsigned qid) {
  uint32_t sqe[16];
  queue_init(cq, IOCQ1_BASE + 0x2000u * qid, 16);
  queue_init(sq, IOSQ1_BASE + 0x2000u * qid, 16);
  make_sqe(sqe, 0x05, 0x100 + qid, cq->base, 0, (15u << 16) | qid, (1u << 16) | 3u);
  admin_hw(func, asq, acq, sqe, 0, 0);
  make_sqe(sqe, 0x01, 0x200 + qid, sq->base, 0, (15u << 16) | qid, (qid << 16) | 1u);
  admin_hw(func, asq, acq, sqe, 0, 1);
}

/* Controller-to-host data through a translation: MWr carry the translated address */
static void c2h_translated(int func, unsigned long long translated, unsigned first, unsigned len,
                           unsigned seed, int expect_good) {
  unsigned done = 0;
  while (done < len) {
    unsigned data[1024];
    unsigned i;
    memset(data, 0, sizeof(data));
    for (i = 0; i < MPS_BYTES; i++)
      data[i / 4] |= (unsigned)pattern(seed, first + done + i) << (8 * (i % 4));
    if (expect_good)
      expect_ok(bnv_model_tx_mwr(func, translated + done, 1, MPS_BYTES / 4, data), "ATS MWr");
    else
      expect_reject(bnv_model_tx_mwr(func, translated + done, 1, MPS_BYTES / 4, data),
                    "MWr with an invalidated translation");
    done += MPS_BYTES;
  }
}

static void scenario_resets(void) {
  host_queue asq[2], acq[2], sq[2], cq[2];
  uint32_t sqe[16];
  uint32_t read30[16], read31[16], read32[16];

  bnv_model_reset(4, 16);
  injected = 0;
  enable_function(0, &asq[0], &acq[0]);
  enable_function(1, &asq[1], &acq[1]);
  create_pair(0, &asq[0], &acq[0], &sq[0], &cq[0], 1);
  create_pair(1, &asq[1], &acq[1], &sq[1], &cq[1], 1);

  /* A head past the posted CQEs of a quiet CQ is dropped and leaves the head where it was */
  mmio32(1, 0x1004 + 8, 5);

  /* Delete SQ 1 of function 0 with three commands in flight */
  make_sqe(read30, 0x02, 0x30, 0x400000ull, 0, 0, 0);
  make_sqe(read31, 0x02, 0x31, 0x410000ull, 0, 0, 0);
  make_sqe(read32, 0x02, 0x32, 0x420000ull, 0, 0, 0);
  sq_post(0, &sq[0], read30);
  sq_post(0, &sq[0], read31);
  sq_post(0, &sq[0], read32);
  sq_ring(0, 1, &sq[0]);
  expect_ok(sq_fetch(0, &sq[0], 3, 10), "fetch of 3");
  expect_ok(bnv_model_be_command(20, 0, 1, read30), "COMMAND 0x30");
  expect_ok(bnv_model_be_command(21, 0, 1, read31), "COMMAND 0x31");
  buffer_fill(0x40000, 4096, 5);
  expect_ok(bnv_model_be_xfer(20, 0, 0, 4096, 4096, 0x40000), "XFER 0x30");
  c2h_data(0, 0x400000ull, 0, 0x100, 5, -1);
  make_sqe(sqe, 0x00, 0x40, 0, 0, 1, 0);
  sq_post(0, &asq[0], sqe);
  sq_ring(0, 0, &asq[0]);
  expect_ok(sq_fetch(0, &asq[0], 1, 11), "fetch Delete SQ");
  expect_reject(bnv_model_be_abort(0, 1, 2, 3), "SQ ABORT for an SQ not being deleted");
  expect_ok(bnv_model_be_abort(0, 1, 1, 3), "SQ ABORT");
  expect_reject(bnv_model_be_command(22, 0, 1, read32), "COMMAND after its SQ ABORT");
  expect_ok(bnv_model_be_complete(21, 0, 0, 0), "COMPLETE after ABORT, dropped");
  expect_ok(bnv_model_be_xfer_done(20, 0x0007), "XFER_DONE aborted");
  expect_reject(cq_put(0, &cq[0], 0, 1, 0, 0x0008, 0x32), "0008h CQE before ABORT_ACK");
  expect_ok(msi(0, MSI_ADDR1, msi_data(0, 1)), "MSI-X");
  expect_ok(bnv_model_be_abort_ack(3), "ABORT_ACK");
  expect_reject(bnv_model_be_abort_ack(3), "second ABORT_ACK");
  expect_reject(cq_put(0, &cq[0], 0, 1, 0, 0x0000, 0x31), "0x31 with its dropped COMPLETE status");
  expect_ok(msi(0, MSI_ADDR1, msi_data(0, 1)), "MSI-X");
  expect_ok(cq_put(0, &cq[0], 0, 1, 0, 0x0008, 0x30), "0x30 aborted by SQ deletion");
  expect_ok(msi(0, MSI_ADDR1, msi_data(0, 1)), "MSI-X");
  expect_ok(cq_put(0, &acq[0], 0, 0, asq[0].fetched, 0, 0x40), "Delete SQ CQE");
  expect_ok(msi(0, MSI_ADDR0, msi_data(0, 0)), "admin MSI-X");
  cq_release(0, 0, &acq[0]);
  cq_release(0, 1, &cq[0]);
  sq_post(0, &sq[0], read30);
  sq_ring(0, 1, &sq[0]);
  expect_reject(sq_fetch(0, &sq[0], 1, 12), "fetch of a deleted SQ");

  /* Masked vector: the CQE sets the PBA bit and the unmask sends the message */
  mmio32(1, 0x401c, 1);
  make_sqe(sqe, 0x00, 0x50, 0, 0, 0, 0);
  sq_post(1, &sq[1], sqe);
  sq_ring(1, 1, &sq[1]);
  expect_ok(sq_fetch(1, &sq[1], 1, 13), "fetch flush");
  expect_ok(bnv_model_be_command(40, 1, 1, sqe), "COMMAND flush");
  expect_ok(bnv_model_be_complete(40, 0, 0x77, 0), "COMPLETE flush");
  expect_ok(cq_put(1, &cq[1], 0x77, 1, sq[1].fetched, 0, 0x50), "CQE on a masked vector");
  expect_reject(msi(1, MSI_ADDR1, msi_data(1, 1)), "MSI-X on a masked vector");
  expect_ok(bnv_model_mmio_read(1, 0x5000, 0x0f, 0x2), "PBA bit 1");
  mmio32(1, 0x401c, 0);
  expect_ok(msi(1, MSI_ADDR1, msi_data(1, 1)), "MSI-X after unmask");
  expect_ok(bnv_model_mmio_read(1, 0x5000, 0x0f, 0x0), "PBA clear");

  /* PRP2 data pointer with an offset: Invalid PRP Offset, first page still allowed */
  make_sqe(sqe, 0x02, 0x51, 0x800800ull, 0x900100ull, 0, 0);
  sq_post(1, &sq[1], sqe);
  sq_ring(1, 1, &sq[1]);
  expect_ok(sq_fetch(1, &sq[1], 1, 14), "fetch bad PRP");
  expect_ok(bnv_model_be_command(41, 1, 1, sqe), "COMMAND bad PRP");
  buffer_fill(0x50000, 4096, 6);
  expect_ok(bnv_model_be_xfer(41, 0, 0, 4096, 4096, 0x50000), "XFER bad PRP");
  c2h_data(1, 0x800800ull, 0, 0x800, 6, -1);
  {
    unsigned data[1024];
    memset(data, 0, sizeof(data));
    expect_reject(bnv_model_tx_mwr(1, 0x900100ull, 0, 4, data), "MWr through a bad PRP2");
  }
  expect_reject(bnv_model_be_xfer_done(41, 0), "XFER_DONE success on a bad PRP");
  expect_ok(bnv_model_be_complete(41, 0, 0, 0), "COMPLETE bad PRP");
  expect_reject(cq_put(1, &cq[1], 0, 1, sq[1].fetched, 0x4013, 0x51), "CQE after the wrong XFER_DONE");
  expect_ok(msi(1, MSI_ADDR1, msi_data(1, 1)), "MSI-X");
  make_sqe(sqe, 0x02, 0x52, 0x800800ull, 0x900100ull, 0, 0);
  sq_post(1, &sq[1], sqe);
  sq_ring(1, 1, &sq[1]);
  expect_ok(sq_fetch(1, &sq[1], 1, 15), "fetch bad PRP 2");
  expect_ok(bnv_model_be_command(42, 1, 1, sqe), "COMMAND bad PRP 2");
  expect_ok(bnv_model_be_xfer(42, 0, 0, 4096, 4096, 0x50000), "XFER bad PRP 2");
  expect_ok(bnv_model_be_xfer_done(42, 0x4013), "XFER_DONE Invalid PRP Offset");
  expect_ok(bnv_model_be_complete(42, 0, 0, 0), "COMPLETE bad PRP 2");
  expect_ok(cq_put(1, &cq[1], 0, 1, sq[1].fetched, 0x4013, 0x52), "CQE with Invalid PRP Offset");
  expect_ok(msi(1, MSI_ADDR1, msi_data(1, 1)), "MSI-X");
  cq_release(1, 1, &cq[1]);

  /* Translated data, an invalidation in the middle and a new translation */
  bnv_model_fn_sideband(1, 1, 1, 1, 0, 1, 2, 1);
  bnv_model_ats_map(1, 0xa00, 0x7777, 1, 1);
  make_sqe(sqe, 0x02, 0x53, 0xa00000ull, 0, 0, 0);
  sq_post(1, &sq[1], sqe);
  sq_ring(1, 1, &sq[1]);
  expect_ok(sq_fetch(1, &sq[1], 1, 16), "fetch ATS read");
  expect_ok(bnv_model_be_command(43, 1, 1, sqe), "COMMAND ATS read");
  buffer_fill(0x60000, 4096, 7);
  expect_ok(bnv_model_be_xfer(43, 0, 0, 4096, 4096, 0x60000), "XFER ATS read");
  c2h_translated(1, 0x7777000ull, 0, 0x800, 7, 1);
  /* The new translation is answered behind the invalidation on the stream, so it outlives it */
  bnv_model_ats_inval(1, 0xa00, 0);
  bnv_model_ats_map(1, 0xa00, 0x8888, 1, 1);
  expect_ok(bnv_model_ats_inval_done(1, 0xa00, 0), "invalidation done");
  expect_reject(bnv_model_ats_inval_done(1, 0xa00, 0), "invalidation completed twice");
  c2h_translated(1, 0x7777800ull, 0x800, 0x100, 7, 0);
  c2h_translated(1, 0x8888800ull, 0x800, 0x800, 7, 1);
  expect_ok(bnv_model_be_xfer_done(43, 0), "XFER_DONE ATS read");
  expect_ok(bnv_model_be_complete(43, 0, 0, 0), "COMPLETE ATS read");
  expect_ok(cq_put(1, &cq[1], 0, 1, sq[1].fetched, 0, 0x53), "CQE ATS read");
  expect_ok(msi(1, MSI_ADDR1, msi_data(1, 1)), "MSI-X");

  /* With ATS the CQE of a later slot may land first, each in its own slot with its own phase */
  {
    unsigned first = cq[1].tail;
    unsigned second = (first + 1) % cq[1].entries;
    int second_phase = second == 0 ? !cq[1].phase : cq[1].phase;
    make_sqe(sqe, 0x00, 0x54, 0, 0, 0, 0);
    sq_post(1, &sq[1], sqe);
    make_sqe(sqe, 0x00, 0x55, 0, 0, 0, 0);
    sq_post(1, &sq[1], sqe);
    sq_ring(1, 1, &sq[1]);
    expect_ok(sq_fetch(1, &sq[1], 2, 20), "fetch two flushes");
    make_sqe(sqe, 0x00, 0x54, 0, 0, 0, 0);
    expect_ok(bnv_model_be_command(46, 1, 1, sqe), "COMMAND flush 1");
    make_sqe(sqe, 0x00, 0x55, 0, 0, 0, 0);
    expect_ok(bnv_model_be_command(47, 1, 1, sqe), "COMMAND flush 2");
    expect_ok(bnv_model_be_complete(46, 0, 0, 0), "COMPLETE flush 1");
    expect_ok(bnv_model_be_complete(47, 0, 0, 0), "COMPLETE flush 2");
    expect_reject(cqe(1, cq[1].base, (second + 1) % cq[1].entries, 0, 0, 1, sq[1].fetched, 0,
                      (unsigned)second_phase, 0x55),
                  "CQE past the reserved slots");
    expect_ok(cqe(1, cq[1].base, second, 0, 0, 1, sq[1].fetched, 0, (unsigned)second_phase, 0x55),
              "CQE of the later slot first");
    expect_reject(cqe(1, cq[1].base, second, 0, 0, 1, sq[1].fetched, 0, (unsigned)second_phase,
                      0x55),
                  "second CQE in one slot");
    expect_ok(cqe(1, cq[1].base, first, 0, 0, 1, sq[1].fetched, 0, (unsigned)cq[1].phase, 0x54),
              "CQE of the earlier slot after it");
    cq[1].tail = (second + 1) % cq[1].entries;
    if (cq[1].tail <= first) cq[1].phase ^= 1;
    expect_ok(msi(1, MSI_ADDR1, msi_data(1, 1)), "MSI-X flush 1");
    expect_ok(msi(1, MSI_ADDR1, msi_data(1, 1)), "MSI-X flush 2");
    cq_release(1, 1, &cq[1]);
  }

  /* FLR of function 1 with a read in flight, while function 0 runs an admin command */
  make_sqe(sqe, 0x02, 0x60, 0xb00000ull, 0, 0, 0);
  sq_post(1, &sq[1], sqe);
  sq_ring(1, 1, &sq[1]);
  expect_ok(sq_fetch(1, &sq[1], 1, 17), "fetch before FLR");
  expect_ok(bnv_model_be_command(44, 1, 1, sqe), "COMMAND before FLR");
  buffer_fill(0x70000, 4096, 8);
  expect_ok(bnv_model_be_xfer(44, 0, 0, 4096, 4096, 0x70000), "XFER before FLR");
  c2h_data(1, 0xb00000ull, 0, 0x100, 8, -1);
  make_sqe(read30, 0x06, 0x41, 0x300000ull, 0, 1, 0);
  sq_post(0, &asq[0], read30);
  sq_ring(0, 0, &asq[0]);
  bnv_model_fn_flr(1);
  expect_ok(sq_fetch(0, &asq[0], 1, 18), "fetch Identify");
  expect_ok(bnv_model_be_abort(1, 0, 0, 4), "function ABORT");
  expect_ok(bnv_model_be_command(45, 0, 0, read30), "COMMAND Identify");
  buffer_fill(0x80000, 4096, 9);
  expect_ok(bnv_model_be_xfer(45, 0, 0, 4096, 4096, 0x80000), "XFER Identify");
  expect_ok(bnv_model_be_xfer_done(44, 0x0007), "XFER_DONE aborted by FLR");
  expect_ok(bnv_model_be_complete(44, 0, 0, 0), "COMPLETE after FLR ABORT, dropped");
  c2h_data(0, 0x300000ull, 0, 0x1000, 9, -1);
  expect_ok(bnv_model_be_xfer_done(45, 0), "XFER_DONE Identify");
  expect_ok(bnv_model_be_abort_ack(4), "function ABORT_ACK");
  expect_ok(bnv_model_fn_flr_done(1), "FLR done");
  expect_ok(bnv_model_be_complete(45, 0, 0x1234, 0), "COMPLETE Identify");
  expect_ok(cq_put(0, &acq[0], 0x1234, 0, asq[0].fetched, 0, 0x41), "Identify CQE");
  expect_ok(msi(0, MSI_ADDR0, msi_data(0, 0)), "admin MSI-X");
  cq_release(0, 0, &acq[0]);
  {
    unsigned data[1024];
    memset(data, 0, sizeof(data));
    expect_reject(bnv_model_tx_mwr(1, 0xb00100ull, 0, 64, data), "data of a reset function");
  }
  expect_ok(read_csts(1, 0), "CSTS after FLR");
  expect_reject(bnv_model_fw_event(1, 5, 0x3), "EV_RESET_DONE of the FLR with CC.EN");
  expect_ok(bnv_model_fw_event(1, 5, 0x2), "EV_RESET_DONE of the FLR");
  expect_reject(bnv_model_fw_event(1, 5, 0x2), "second EV_RESET_DONE of the FLR");
  expect_ok(bnv_model_mmio_read(1, 0x4008, 0xff, 0x0000000100000000ull), "MSI-X entry after FLR");
  expect_ok(bnv_model_mmio_read(1, 0x0010, 0xf0, 0), "CC after FLR");

  /* CC.EN cleared and set with the admin queues mid-ring: they start again at slot 0, phase 1.
     Registers stay live while the reset runs, RDY holds until it finishes and an enable written
     meanwhile is held until then. */
  mmio32(0, 0x14, (6u << 16) | (4u << 20));
  expect_ok(read_csts(0, 1), "CSTS.RDY held while the reset runs");
  expect_reject(read_csts(0, 0x3), "CFS during a controller reset");
  expect_ok(bnv_model_mmio_read(0, 0x10, 0xf0, (unsigned long long)((6u << 16) | (4u << 20)) << 32),
            "CC during the reset");
  expect_ok(bnv_model_mmio_read(0, 0x08, 0x0f, 0x00020400), "VS during the reset");
  expect_reject(bnv_model_mmio_read(0, 0x08, 0x0f, 0), "VS reading zero during the reset");
  expect_ok(bnv_model_be_abort(0, 0, 0, 5), "function ABORT for CC.EN");
  expect_ok(bnv_model_be_abort_ack(5), "ABORT_ACK for CC.EN");
  mmio32(0, 0x14, 1u | (6u << 16) | (4u << 20));
  expect_ok(bnv_model_mmio_read(0, 0x10, 0xf0,
                                (unsigned long long)(1u | (6u << 16) | (4u << 20)) << 32),
            "CC with the held enable");
  expect_ok(read_csts(0, 1), "CSTS.RDY still held with an enable waiting");
  expect_ok(read_csts(0, 0), "CSTS zero as the reset finishes");
  expect_ok(read_csts(0, 1), "CSTS ready from the held enable");
  queue_init(&asq[0], ASQ_BASE, 8);
  queue_init(&acq[0], ACQ_BASE, 8);
  make_sqe(sqe, 0x05, 0x42, IOCQ1_BASE, 0, (15u << 16) | 1u, 1u);
  sq_post(0, &asq[0], sqe);
  sq_ring(0, 0, &asq[0]);
  expect_ok(sq_fetch(0, &asq[0], 1, 19), "fetch at slot 0 after re-enable");
  expect_reject(cqe(0, ACQ_BASE, 5, 0, 0, 0, 1, 0, 1, 0x42), "CQE at the old tail");
  expect_ok(cq_put(0, &acq[0], 0, 0, 1, 0, 0x42), "CQE at slot 0 after re-enable");
  expect_ok(msi(0, MSI_ADDR0, msi_data(0, 0)), "admin MSI-X");

  /* Normal shutdown */
  mmio32(0, 0x14, 1u | (1u << 14) | (6u << 16) | (4u << 20));
  expect_ok(read_csts(0, 0x5), "SHST in progress");
  expect_reject(read_csts(0, 0x9), "SHST complete before the firmware acknowledgement");
  bnv_model_apb_write(0x34, 0);
  expect_ok(read_csts(0, 0x9), "SHST complete");

  /* CC.EN cleared after the shutdown, then an abrupt shutdown that keeps RDY */
  mmio32(0, 0x14, (6u << 16) | (4u << 20));
  expect_ok(read_csts(0, 0x9), "CSTS kept while the reset runs");
  expect_ok(read_csts(0, 0), "CSTS zero after the reset");
  mmio32(0, 0x14, 1u | (6u << 16) | (4u << 20));
  expect_ok(read_csts(0, 1), "CSTS ready before the abrupt shutdown");
  mmio32(0, 0x14, 1u | (2u << 14) | (6u << 16) | (4u << 20));
  expect_ok(read_csts(0, 0x1), "RDY during the abrupt shutdown");
  expect_ok(bnv_model_mmio_read(0, 0x08, 0x0f, 0x00020400), "VS during the abrupt shutdown");
  expect_ok(read_csts(0, 0x9), "SHST complete with RDY kept");
  expect_reject(read_csts(0, 0x8), "RDY cleared by an abrupt shutdown");
  mmio32(0, 0x14, (6u << 16) | (4u << 20));
  expect_ok(read_csts(0, 0), "CSTS zero after CC.EN cleared");

  /* Reset causes of function 0 so far: two CC.EN resets, an abrupt shutdown and a third one */
  expect_ok(bnv_model_fw_event(0, 5, 0x1), "EV_RESET_DONE of the first CC.EN reset");
  expect_reject(bnv_model_fw_event(0, 5, 0x9), "EV_RESET_DONE across resets the model saw end");
  expect_ok(bnv_model_fw_event(0, 5, 0x1), "EV_RESET_DONE of the second CC.EN reset");
  expect_ok(bnv_model_fw_event(0, 5, 0x8), "EV_RESET_DONE of the abrupt shutdown");
  expect_ok(bnv_model_fw_event(0, 5, 0x1), "EV_RESET_DONE of the last CC.EN reset");
  expect_reject(bnv_model_fw_event(0, 5, 0x1), "EV_RESET_DONE without a reset");

  /* CC.EN cleared and then an FLR: the FLR joins, or finds the controller reset over */
  enable_function(2, &asq[1], &acq[1]);
  mmio32(2, 0x14, (6u << 16) | (4u << 20));
  bnv_model_fn_flr(2);
  expect_ok(bnv_model_fn_flr_done(2), "FLR done after CC.EN cleared");
  expect_reject(bnv_model_fw_event(2, 5, 0x2), "EV_RESET_DONE without the CC.EN cause");
  expect_ok(bnv_model_fw_event(2, 5, 0x3), "EV_RESET_DONE of both");
  enable_function(2, &asq[1], &acq[1]);
  mmio32(2, 0x14, (6u << 16) | (4u << 20));
  bnv_model_fn_flr(2);
  expect_ok(bnv_model_fn_flr_done(2), "FLR done after CC.EN cleared");
  expect_ok(bnv_model_fw_event(2, 5, 0x1), "EV_RESET_DONE of the CC.EN reset alone");
  expect_ok(bnv_model_fw_event(2, 5, 0x2), "EV_RESET_DONE of the FLR alone");

  /* An abrupt shutdown that an FLR joins, and a CC.EN write during an FLR, which is dropped */
  enable_function(2, &asq[1], &acq[1]);
  mmio32(2, 0x14, 1u | (2u << 14) | (6u << 16) | (4u << 20));
  bnv_model_fn_flr(2);
  mmio32(2, 0x14, (2u << 14) | (6u << 16) | (4u << 20));
  expect_ok(bnv_model_fn_flr_done(2), "FLR done after the abrupt shutdown");
  expect_reject(bnv_model_fw_event(2, 5, 0xb), "EV_RESET_DONE with a write dropped in the FLR");
  expect_ok(bnv_model_fw_event(2, 5, 0xa), "EV_RESET_DONE of the abrupt shutdown and the FLR");
  expect_ok(read_csts(2, 0), "CSTS after the FLR");

  expect_ok(bnv_model_final_check(), "final check after resets");
}

/* Random commands whose PRP layout is built here, so every byte's host address is known */

typedef struct random_state {
  unsigned long long value;
} random_state;

static unsigned draw(random_state *rng, unsigned limit) {
  rng->value = rng->value * 6364136223846793005ull + 1442695040888963407ull;
  return (unsigned)((rng->value >> 33) % limit);
}

#define RANDOM_MAX_PAGES 64

/* List blocks to read for the command being built */
static struct {
  unsigned long long addr;
  unsigned len;
} list_reads[RANDOM_MAX_PAGES];
static unsigned list_count;
#define RANDOM_IN_FLIGHT 6

typedef struct random_cmd {
  int live;
  unsigned cid;
  int tag;
  int to_ctrl;
  unsigned total;
  unsigned long long prp1;
  unsigned long long data_page[RANDOM_MAX_PAGES];
  unsigned buf_addr;
  unsigned seed;
  uint32_t sqe[16];
  unsigned nlist;
  struct {
    unsigned long long addr;
    unsigned len;
  } lists[RANDOM_MAX_PAGES];
} random_cmd;

static unsigned long long next_page;

static unsigned long long take_page(unsigned page) {
  unsigned long long addr = next_page;
  next_page += page * 3ull;
  map_range(0, addr, page);
  return addr;
}

static unsigned long long byte_host(const random_cmd *cmd, unsigned page, unsigned byte) {
  unsigned first = page - (unsigned)(cmd->prp1 & (page - 1));
  if (byte < first) return cmd->prp1 + byte;
  return cmd->data_page[(byte - first) / page] + (byte - first) % page;
}

/* Build PRP2 and the list pages, the list pointer carrying an offset that forces chaining */
static unsigned long long build_prp2(int func, random_cmd *cmd, unsigned page, random_state *rng) {
  unsigned first = page - (unsigned)(cmd->prp1 & (page - 1));
  unsigned entries;
  unsigned done = 0;
  unsigned long long list;
  unsigned long long prp2;
  unsigned avail;
  if (cmd->total <= first) return 0;
  entries = (cmd->total - first + page - 1) / page;
  if (entries == 1) return cmd->data_page[0];
  avail = 2 + draw(rng, 6);
  list = take_page(page) + page - avail * 8u;
  prp2 = list;
  for (;;) {
    unsigned slot;
    list_reads[list_count].addr = list;
    list_reads[list_count].len = avail * 8u;
    list_count++;
    if (entries - done <= avail) {
      for (slot = 0; slot < entries - done; slot++)
        host_write_qword_f(func, list + slot * 8u, cmd->data_page[done + slot]);
      break;
    }
    for (slot = 0; slot < avail - 1; slot++)
      host_write_qword_f(func, list + slot * 8u, cmd->data_page[done + slot]);
    done += avail - 1;
    {
      unsigned long long next = take_page(page);
      host_write_qword_f(func, list + (avail - 1) * 8u, next);
      list = next;
    }
    avail = page / 8;
  }
  return prp2;
}

static void random_data_c2h(int func, const random_cmd *cmd, unsigned page, unsigned offset,
                            unsigned length, unsigned mps, random_state *rng) {
  unsigned pos = offset;
  while (pos < offset + length) {
    unsigned long long addr = byte_host(cmd, page, pos);
    unsigned chunk = 4 * (1 + draw(rng, mps / 4));
    unsigned data[1024];
    unsigned i;
    if (chunk > offset + length - pos) chunk = offset + length - pos;
    if (chunk > 0x1000u - (unsigned)(addr & 0xfffu)) chunk = 0x1000u - (unsigned)(addr & 0xfffu);
    for (i = 1; i < chunk; i++)
      if (byte_host(cmd, page, pos + i) != addr + i) break;
    chunk = i & ~3u;
    memset(data, 0, sizeof(data));
    for (i = 0; i < chunk; i++) data[i / 4] |= (unsigned)pattern(cmd->seed, pos + i) << (8 * (i % 4));
    expect_ok(bnv_model_tx_mwr(func, xlate(addr), ats_offset != 0, (int)(chunk / 4), data),
              "random data MWr");
    pos += chunk;
  }
}

static void random_data_h2c(int func, const random_cmd *cmd, unsigned page, unsigned offset,
                            unsigned length, unsigned buf_addr, unsigned mrrs, random_state *rng) {
  unsigned pos = offset;
  unsigned line;
  static int tag = 96;
  while (pos < offset + length) {
    unsigned long long addr = byte_host(cmd, page, pos);
    unsigned chunk = 4 * (1 + draw(rng, mrrs / 4));
    unsigned i;
    if (chunk > offset + length - pos) chunk = offset + length - pos;
    if (chunk > 0x1000u - (unsigned)(addr & 0xfffu)) chunk = 0x1000u - (unsigned)(addr & 0xfffu);
    for (i = 1; i < chunk; i++)
      if (byte_host(cmd, page, pos + i) != addr + i) break;
    chunk = i & ~3u;
    expect_ok(bnv_model_tx_mrd(func, xlate(addr), ats_offset != 0, (int)chunk, tag),
              "random data MRd");
    tag = tag == 255 ? 96 : tag + 1;
    pos += chunk;
  }
  for (line = buf_addr; line < buf_addr + length; line += 64) {
    uint32_t words[16];
    unsigned long long strobe = 0;
    unsigned i;
    memset(words, 0, sizeof(words));
    for (i = 0; i < 64 && line + i < buf_addr + length; i++) {
      words[i / 4] |= (uint32_t)pattern(cmd->seed, offset + (line - buf_addr) + i) << (8 * (i % 4));
      strobe |= 1ull << i;
    }
    expect_ok(bnv_model_axi_write(line, words, strobe), "random AXI write");
  }
}

static void scenario_random(unsigned long long seed, unsigned mps_field, unsigned count,
                            int use_ats) {
  random_state rng;
  host_queue asq, acq, sq, cq;
  random_cmd cmds[RANDOM_IN_FLIGHT];
  unsigned page = 4096u << mps_field;
  unsigned issued = 0;
  unsigned finished = 0;
  unsigned next_tag = 100;
  unsigned buf_next = 0x100000;
  int i;

  rng.value = seed;
  next_page = 0x10000000ull;
  bnv_model_reset(2, 8);
  injected = 0;
  ats_offset = use_ats ? 0x7000000000ull : 0;
  memset(cmds, 0, sizeof(cmds));
  bnv_model_fn_sideband(0, 1, 1, 1, 0, 1, 2, use_ats);
  map_range(0, ASQ_BASE, 0x1000);
  map_range(0, ACQ_BASE, 0x1000);
  map_range(0, IOCQ1_BASE + 0x2000u, 0x1000);
  map_range(0, IOSQ1_BASE + 0x2000u, 0x1000);
  mmio32(0, 0x4000, (unsigned)MSI_ADDR0);
  mmio32(0, 0x4008, 0x40);
  mmio32(0, 0x400c, 0);
  mmio32(0, 0x4010, (unsigned)MSI_ADDR1);
  mmio32(0, 0x4018, 0x41);
  mmio32(0, 0x401c, 0);
  queue_init(&asq, ASQ_BASE, 4);
  queue_init(&acq, ACQ_BASE, 4);
  mmio32(0, 0x24, (3u << 16) | 3u);
  mmio32(0, 0x28, (unsigned)ASQ_BASE);
  mmio32(0, 0x30, (unsigned)ACQ_BASE);
  mmio32(0, 0x14, 1u | (mps_field << 7) | (6u << 16) | (4u << 20));
  expect_ok(read_csts(0, 1), "CSTS ready");
  create_pair(0, &asq, &acq, &sq, &cq, 1);

  while (finished < count) {
    int slot = (int)draw(&rng, RANDOM_IN_FLIGHT);
    random_cmd *cmd = &cmds[slot];
    if (!cmd->live && issued < count) {
      unsigned pages;
      unsigned k;
      unsigned long long prp2;
      cmd->live = 1;
      cmd->cid = 0x1000 + issued;
      cmd->tag = (int)next_tag;
      next_tag = next_tag == 4000 ? 100 : next_tag + 1;
      cmd->to_ctrl = (int)draw(&rng, 2);
      cmd->total = 4 * (1 + draw(&rng, draw(&rng, 4) == 0 ? 16384 : 2048));
      cmd->prp1 = take_page(page) + 4 * draw(&rng, page / 4);
      cmd->seed = issued + 11;
      pages = (cmd->total + page) / page + 1;
      for (k = 0; k < pages && k < RANDOM_MAX_PAGES; k++) cmd->data_page[k] = take_page(page);
      list_count = 0;
      prp2 = build_prp2(0, cmd, page, &rng);
      if (cmd->to_ctrl) {
        unsigned byte;
        for (byte = 0; byte < cmd->total; byte += 4) {
          unsigned value = 0;
          unsigned b;
          for (b = 0; b < 4; b++) value |= (unsigned)pattern(cmd->seed, byte + b) << (8 * b);
          bnv_model_host_mem_write(0, byte_host(cmd, page, byte), value);
        }
      }
      make_sqe(cmd->sqe, cmd->to_ctrl ? 0x01 : 0x02, cmd->cid, cmd->prp1, prp2, 0, 0);
      sq_post(0, &sq, cmd->sqe);
      sq_ring(0, 1, &sq);
      if (use_ats && issued == 0) {
        expect_reject(bnv_model_tx_mrd(0, sq.base + sq.fetched * 64u, 0, 64, 0),
                      "fetch without AT while ATS is enabled");
        sq.fetched = (sq.fetched + 1) % sq.entries;
      } else {
        expect_ok(sq_fetch(0, &sq, 1, (int)(issued % 64)), "random fetch");
      }
      expect_ok(bnv_model_be_command(cmd->tag, 0, 1, cmd->sqe), "random COMMAND");
      issued++;
      cmd->nlist = list_count;
      memcpy(cmd->lists, list_reads, sizeof(list_reads));
    } else if (cmd->live) {
      unsigned offset = 0;
      while (offset < cmd->total) {
        unsigned length = 4 * (1 + draw(&rng, (cmd->total - offset) / 4));
        unsigned buf_addr = buf_next;
        buf_next = (buf_next + length + 63) & ~63u;
        if (buf_next > 0x4000000) buf_next = 0x100000;
        if (!cmd->to_ctrl) {
          unsigned b;
          uint32_t words[16];
          for (b = 0; b < length; b += 64) {
            unsigned i2;
            memset(words, 0, sizeof(words));
            for (i2 = 0; i2 < 64; i2++)
              words[i2 / 4] |= (uint32_t)pattern(cmd->seed, offset + b + i2) << (8 * (i2 % 4));
            bnv_model_buf_write(buf_addr + b, words, ~0ull);
          }
        }
        expect_ok(bnv_model_be_xfer(cmd->tag, cmd->to_ctrl, offset, length, cmd->total, buf_addr),
                  "random XFER");
        if (offset == 0) {
          unsigned l;
          for (l = 0; l < cmd->nlist; l++) {
            unsigned done = 0;
            while (done < cmd->lists[l].len) {
              unsigned block = cmd->lists[l].len - done;
              if (block > 512) block = 512;
              expect_ok(bnv_model_tx_mrd(0, xlate(cmd->lists[l].addr + done), ats_offset != 0,
                                         (int)block, 64 + (int)(l % 32)),
                        "random list read");
              done += block;
            }
          }
        }
        if (cmd->to_ctrl)
          random_data_h2c(0, cmd, page, offset, length, buf_addr, 512, &rng);
        else
          random_data_c2h(0, cmd, page, offset, length, 256, &rng);
        expect_ok(bnv_model_be_xfer_done(cmd->tag, 0), "random XFER_DONE");
        offset += length;
      }
      expect_ok(bnv_model_be_complete(cmd->tag, 0, cmd->cid, 0), "random COMPLETE");
      expect_ok(cq_put(0, &cq, cmd->cid, 1, sq.fetched, 0, cmd->cid), "random CQE");
      expect_ok(msi(0, MSI_ADDR1, 0x41), "random MSI-X");
      cq_release(0, 1, &cq);
      cmd->live = 0;
      finished++;
    }
  }
  for (i = 0; i < RANDOM_IN_FLIGHT; i++)
    if (cmds[i].live) printf("test_model: command left over\n");
  expect_ok(bnv_model_final_check(), "final check after random traffic");
  if (bnv_model_error_count() != injected) {
    printf("test_model: FAIL: model counted %d errors for %d injected\n", bnv_model_error_count(),
           injected);
    failures++;
  }
  ats_offset = 0;
}

/* Coalescing per vector: a count on an I/O vector, none on the admin CQ, a disabled vector */
static void flush_cqe(int func, host_queue *sq, host_queue *cq, unsigned cid, int tag) {
  uint32_t sqe[16];
  make_sqe(sqe, 0x00, cid, 0, 0, 0, 0);
  sq_post(func, sq, sqe);
  sq_ring(func, 1, sq);
  expect_ok(sq_fetch(func, sq, 1, tag), "fetch flush");
  expect_ok(bnv_model_be_command(tag, func, 1, sqe), "COMMAND flush");
  expect_ok(bnv_model_be_complete(tag, 0, 0, 0), "COMPLETE flush");
  expect_ok(cq_put(func, cq, 0, 1, sq->fetched, 0, cid), "flush CQE");
}

static void scenario_coalescing(void) {
  host_queue asq, acq, sq, cq;
  uint32_t sqe[16];
  int errors_before;

  bnv_model_reset(4, 16);
  errors_before = bnv_model_error_count();
  injected = 0;
  enable_function(2, &asq, &acq);
  create_pair(2, &asq, &acq, &sq, &cq, 1);
  bnv_model_apb_write(0x1000 + 0x40 * 2 + 0x24, 2);

  flush_cqe(2, &sq, &cq, 0x60, 50);
  expect_reject(msi(2, MSI_ADDR1, msi_data(2, 1)), "message below the count");
  flush_cqe(2, &sq, &cq, 0x61, 51);
  expect_ok(msi(2, MSI_ADDR1, msi_data(2, 1)), "message at the count");
  cq_release(2, 1, &cq);

  /* A CQE counted after the release may reach TX ahead of the message and starts the next batch */
  flush_cqe(2, &sq, &cq, 0x64, 54);
  flush_cqe(2, &sq, &cq, 0x65, 55);
  flush_cqe(2, &sq, &cq, 0x66, 56);
  expect_ok(msi(2, MSI_ADDR1, msi_data(2, 1)), "message after a CQE of the next batch");
  expect_reject(msi(2, MSI_ADDR1, msi_data(2, 1)), "second message for one CQE below the count");
  bnv_model_apb_write(0x1000 + 0x40 * 2 + 0x24, 3u << 16);
  expect_ok(msi(2, MSI_ADDR1, msi_data(2, 1)), "timed release of the CQE left over");
  expect_reject(msi(2, MSI_ADDR1, msi_data(2, 1)), "timed message with nothing counted");
  bnv_model_apb_write(0x1000 + 0x40 * 2 + 0x24, 2);
  cq_release(2, 1, &cq);

  make_sqe(sqe, 0x09, 0x62, 0, 0, 7, 0);
  sq_post(2, &asq, sqe);
  sq_ring(2, 0, &asq);
  expect_ok(sq_fetch(2, &asq, 1, 52), "admin fetch");
  expect_ok(bnv_model_be_command(52, 2, 0, sqe), "admin COMMAND");
  expect_ok(bnv_model_be_complete(52, 0, 0, 0), "admin COMPLETE");
  expect_ok(cq_put(2, &acq, 0, 0, asq.fetched, 0, 0x62), "admin CQE");
  expect_ok(msi(2, MSI_ADDR0, msi_data(2, 0)), "admin message not coalesced");
  cq_release(2, 0, &acq);

  bnv_model_apb_write(0x1000 + 0x40 * 2 + 0x30, 1u << 1);
  flush_cqe(2, &sq, &cq, 0x63, 53);
  expect_ok(msi(2, MSI_ADDR1, msi_data(2, 1)), "message of a vector with coalescing off");
  cq_release(2, 1, &cq);

  if (bnv_model_error_count() - errors_before != injected) {
    printf("test_model: FAIL: coalescing counted %d errors for %d injected\n",
           bnv_model_error_count() - errors_before, injected);
    failures++;
  }
}

/* Fetch reads of one SQ in any order */
static void scenario_fetch_order(void) {
  host_queue asq, acq, sq, cq;
  uint32_t sqe[16];
  unsigned i;
  int errors_before;

  bnv_model_reset(4, 16);
  errors_before = bnv_model_error_count();
  injected = 0;
  enable_function(3, &asq, &acq);
  create_pair(3, &asq, &acq, &sq, &cq, 1);
  for (i = 0; i < 12; i++) {
    make_sqe(sqe, 0x00, 0x70 + i, 0, 0, 0, 0);
    sq_post(3, &sq, sqe);
  }
  sq_ring(3, 1, &sq);
  expect_ok(bnv_model_tx_mrd(3, sq.base + 8 * 64, 0, 4 * 64, 20), "fetch of slots 8 to 11 first");
  expect_reject(bnv_model_tx_mrd(3, sq.base + 10 * 64, 0, 2 * 64, 21), "slots 10 and 11 again");
  expect_reject(bnv_model_tx_mrd(3, sq.base + 12 * 64, 0, 64, 22), "slot 12, never posted");
  expect_ok(bnv_model_tx_mrd(3, sq.base, 0, 8 * 64, 23), "fetch of slots 0 to 7");
  expect_reject(bnv_model_tx_mrd(3, sq.base, 0, 64, 24), "slot 0 again");

  if (bnv_model_error_count() - errors_before != injected) {
    printf("test_model: FAIL: fetch order counted %d errors for %d injected\n",
           bnv_model_error_count() - errors_before, injected);
    failures++;
  }
}

int main(void) {
  scenario_basic();
  scenario_resets();
  if (bnv_model_error_count() != injected) {
    printf("test_model: FAIL: model counted %d errors for %d injected\n", bnv_model_error_count(),
           injected);
    failures++;
  }
  scenario_coalescing();
  scenario_fetch_order();
  scenario_random(0x5eed0001ull, 0, 300, 0);
  scenario_random(0x5eed0002ull, 1, 200, 0);
  scenario_random(0x5eed0003ull, 0, 300, 1);

  if (failures) {
    printf("TEST FAILED: test_model: %d checks wrong\n", failures);
    return 1;
  }
  printf("TEST PASSED: test_model\n");
  return 0;
}
