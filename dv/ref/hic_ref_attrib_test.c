// ============================================================================
// hic_ref_attrib_test.c : self-test of downstream write attribution
// ============================================================================
#include "hic_ref.c"

// ----------------------------------------------------------------------------
// Testbench memories
// ----------------------------------------------------------------------------
// No case reads back memory behind the master ports, so the memories hold
// zeros and drop writes.
void tb_dram_peek_line(uint64_t line, svBitVecVal *data) {
  (void)line;
  memset(data, 0, LINE_BYTES);
}

void tb_dram_poke_line(uint64_t line, const svBitVecVal *data) {
  (void)line;
  (void)data;
}

void tb_far_peek_half(uint64_t unit, svBitVecVal *data) {
  (void)unit;
  memset(data, 0, LINE_BYTES / 2);
}

void tb_far_poke_half(uint64_t unit, const svBitVecVal *data) {
  (void)unit;
  (void)data;
}

// ----------------------------------------------------------------------------
// Stimulus
// ----------------------------------------------------------------------------
#define REG_CTRL        0x008
#define REG_HOST_PAGES  0x010
#define REG_TT_BASE     0x014
#define REG_CBMP_BASE   0x018
#define REG_FBMP_BASE   0x01C
#define REG_MGD_BASE    0x020
#define REG_MGD_CHUNKS  0x024
#define REG_POOL_LIMIT  0x028

#define TEST_MGD_BASE   16
#define DEMAND_ID       0x0D
#define NO_STROBES      0x0000000000000000ull
#define ALL_STROBES     0xFFFFFFFFFFFFFFFFull

static uint64_t now;
static int failures;
static int errors_before;

// The model keeps its error count over a reset, so each case counts from
// its own start.
static void setup(void) {
  errors_before = ref_errors();
  ref_reset();
  ref_set_variant(0);
  ref_apb_wr(REG_HOST_PAGES, 64, 0, now++);
  ref_apb_wr(REG_TT_BASE, 0, 0, now++);
  ref_apb_wr(REG_CBMP_BASE, 1, 0, now++);
  ref_apb_wr(REG_FBMP_BASE, 2, 0, now++);
  ref_apb_wr(REG_MGD_BASE, TEST_MGD_BASE, 0, now++);
  ref_apb_wr(REG_MGD_CHUNKS, 512, 0, now++);
  ref_apb_wr(REG_POOL_LIMIT, 512, 0, now++);
  ref_apb_wr(REG_CTRL, 1, 0, now++);
}

static void line_fill(uint32_t *words, uint8_t value) { memset(words, value, LINE_BYTES); }

static void mask_words(uint32_t *strb, uint64_t mask) {
  strb[0] = (uint32_t)mask;
  strb[1] = (uint32_t)(mask >> 32);
}

// One-beat write of one host line
static void host_write(int port, int id, uint32_t page, uint32_t offset, uint64_t mask,
                       uint8_t value) {
  uint32_t data[LINE_BYTES / 4];
  uint32_t strb[2];
  line_fill(data, value);
  mask_words(strb, mask);
  ref_aw(port, id, ((uint64_t)page << 12) | ((uint64_t)offset << 6), 0, 6, BURST_INCR, now++);
  ref_w(port, data, strb, 1, now++);
}

// Demand write of a frame line, reported at its response
static void frame_write(uint32_t frame, uint32_t offset, uint64_t mask, uint8_t value, int resp) {
  uint32_t data[LINE_BYTES / 4];
  uint32_t strb[2];
  line_fill(data, value);
  mask_words(strb, mask);
  uint64_t dline = ((uint64_t)(TEST_MGD_BASE + frame) << 6) | offset;
  ref_dram_wr(1, DEMAND_ID, dline, data, strb, resp, now++);
}

static void host_b(int port, int id, int resp) { ref_b(port, id, resp, now++); }

static void demand_write_record(int port, int id, uint32_t page, uint32_t offset, int resp) {
  uint64_t addr = ((uint64_t)page << 12) | ((uint64_t)offset << 6);
  uint32_t d0 = EC_DEM_WR | ((uint32_t)id << 8) | ((uint32_t)port << 16) | (1u << 17) |
                ((uint32_t)RESP_SLVERR << 18);
  uint32_t d2 = (uint32_t)((addr >> 32) & 0xFF) | ((uint32_t)resp << 8);
  ref_elog_record(d0, (uint32_t)addr, d2, (uint32_t)now, now);
  now++;
}

static void report(const char *name, int expect_errors) {
  int errors = ref_errors() - errors_before;
  int ok = errors == expect_errors;
  printf("%s refattrib %s (%d model errors, %d expected)\n", ok ? "PASS" : "FAIL", name, errors,
         expect_errors);
  if (!ok) failures++;
}

// ----------------------------------------------------------------------------
// Cases
// ----------------------------------------------------------------------------
// Two writes with no strobe set to line 50 of two pages wait together. The
// frame write that serves the younger one is answered first, and its host B
// follows, which HIC-ORD-06 allows.
static void case_equal_writes(void) {
  setup();
  host_write(1, 0x4F, 2, 50, NO_STROBES, 0);
  host_write(0, 0x32, 1, 50, NO_STROBES, 0);
  frame_write(5, 50, NO_STROBES, 0, RESP_OKAY);
  host_b(0, 0x32, RESP_OKAY);
  frame_write(6, 50, NO_STROBES, 0, RESP_OKAY);
  host_b(1, 0x4F, RESP_OKAY);
  ref_end_check();
  report("equal_writes", 0);
}

// As above with the first frame write answered SLVERR. The error log record
// names the younger write, whose B is then SLVERR.
static void case_equal_writes_error(void) {
  setup();
  host_write(1, 0x4F, 2, 50, ALL_STROBES, 0x5A);
  host_write(0, 0x32, 1, 50, ALL_STROBES, 0x5A);
  frame_write(5, 50, ALL_STROBES, 0x5A, RESP_SLVERR);
  demand_write_record(0, 0x32, 1, 50, RESP_SLVERR);
  host_b(0, 0x32, RESP_SLVERR);
  frame_write(6, 50, ALL_STROBES, 0x5A, RESP_OKAY);
  host_b(1, 0x4F, RESP_OKAY);
  ref_elog_done(1, 0, 0);
  ref_end_check();
  report("equal_writes_error", 0);
}

static void case_early_b(void) {
  setup();
  host_write(0, 0x10, 3, 7, ALL_STROBES, 0xA5);
  host_b(0, 0x10, RESP_OKAY);
  frame_write(4, 7, ALL_STROBES, 0xA5, RESP_OKAY);
  report("early_b", 1);
}

// One frame write cannot answer for two equal host writes.
static void case_early_b_equal(void) {
  setup();
  host_write(1, 0x4F, 2, 50, NO_STROBES, 0);
  host_write(0, 0x32, 1, 50, NO_STROBES, 0);
  frame_write(5, 50, NO_STROBES, 0, RESP_OKAY);
  host_b(0, 0x32, RESP_OKAY);
  host_b(1, 0x4F, RESP_OKAY);
  report("early_b_equal", 1);
}

static void case_write_without_host(void) {
  setup();
  frame_write(5, 9, ALL_STROBES, 0x11, RESP_OKAY);
  report("write_without_host", 1);
}

static void case_two_frame_writes(void) {
  setup();
  host_write(0, 0x01, 1, 9, ALL_STROBES, 0x11);
  frame_write(5, 9, ALL_STROBES, 0x11, RESP_OKAY);
  frame_write(5, 9, ALL_STROBES, 0x11, RESP_OKAY);
  report("two_frame_writes", 1);
}

// Two writes of one line reach the frame in the order of HIC-ORD-07.
static void case_line_order(void) {
  setup();
  host_write(0, 0x01, 1, 9, ALL_STROBES, 0x11);
  host_write(0, 0x02, 1, 9, ALL_STROBES, 0x22);
  frame_write(5, 9, ALL_STROBES, 0x22, RESP_OKAY);
  report("line_order", 1);
}

int main(void) {
  case_equal_writes();
  case_equal_writes_error();
  case_early_b();
  case_early_b_equal();
  case_write_without_host();
  case_two_frame_writes();
  case_line_order();
  printf("%s refattrib %d cases failed\n", failures ? "FAIL" : "PASS", failures);
  return failures ? 1 : 0;
}
