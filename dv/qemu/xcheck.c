/* Cross-check program that QEMU runs */
#include <stdint.h>

#define UART_THR ((volatile uint8_t *)0x10000000UL)
#define TEST_FINISHER ((volatile uint32_t *)0x100000UL)
#define FINISHER_PASS 0x5555

#define CODE_BASE 0x80000000UL
#define USER_CODE_VA 0xC0000000UL
#define PAGE_SIZE 4096UL

#define ENVCFG_ADUE (1UL << 61)
#define ENVCFG_PBMTE (1UL << 62)
#define SSTATUS_SUM (1UL << 18)
#define SSTATUS_MXR (1UL << 19)
#define MSTATUS_MPP_SHIFT 11
#define MSTATUS_MPV (1UL << 39)
#define PMP_NAPOT 0x18UL
#define PMP_RWX 0x07UL
#define ATP_MODE_SHIFT 60

#define CAUSE_ECALL_U 8
#define CAUSE_ECALL_VS 10

enum { MODE_S, MODE_U, MODE_VS, MODE_VU };

extern const char case_text[];
extern const char case_text_end[];
extern volatile uint64_t trap_record[6];
extern char load_stub[];
extern void run_access(uint64_t va, uint64_t mode, uint64_t stub_pc);

static const char *const mode_names[] = {"S", "U", "VS", "VU"};

static void put_char(char c) { *UART_THR = (uint8_t)c; }

static void put_text(const char *text) {
  while (*text) put_char(*text++);
}

static void put_hex(uint64_t value) {
  put_char(' ');
  for (int shift = 60; shift >= 0; shift -= 4) put_char("0123456789abcdef"[(value >> shift) & 0xf]);
}

static const char *skip_space(const char *p) {
  while (*p == ' ') p++;
  return p;
}

static const char *read_hex(const char *p, uint64_t *value) {
  uint64_t v = 0;
  p = skip_space(p);
  for (;;) {
    char c = *p;
    if (c >= '0' && c <= '9')
      v = (v << 4) | (uint64_t)(c - '0');
    else if (c >= 'a' && c <= 'f')
      v = (v << 4) | (uint64_t)(c - 'a' + 10);
    else
      break;
    p++;
  }
  *value = v;
  return p;
}

static const char *read_word(const char *p, char *word, int size) {
  int n = 0;
  p = skip_space(p);
  while (*p && *p != ' ' && *p != '\n' && n < size - 1) word[n++] = *p++;
  word[n] = 0;
  return p;
}

static int same(const char *a, const char *b) {
  while (*a && *a == *b) a++, b++;
  return *a == *b;
}

static int mode_of(const char *name) {
  for (int mode = MODE_S; mode <= MODE_VU; mode++)
    if (same(name, mode_names[mode])) return mode;
  return -1;
}

/* Mode that trapped, from mstatus.MPP and MPV saved at the trap */
static int trapped_mode(uint64_t mstatus) {
  int user = ((mstatus >> MSTATUS_MPP_SHIFT) & 3) == 0;
  int virt = (mstatus & MSTATUS_MPV) != 0;
  return virt ? (user ? MODE_VU : MODE_VS) : (user ? MODE_U : MODE_S);
}

static void set_error_page(uint64_t base) {
  uint64_t napot_page = (base >> 2) | ((PAGE_SIZE >> 3) - 1);
  __asm__ volatile("csrw pmpaddr0, %0" ::"r"(napot_page));
  __asm__ volatile("csrw pmpcfg0, %0" ::"r"(((PMP_NAPOT | PMP_RWX) << 8) | PMP_NAPOT));
}

int main(void) {
  uint64_t satp = 0, vsatp = 0;
  uint64_t misa, menvcfg, henvcfg;

  /* Traps stay in M mode, and S and U see all memory */
  __asm__ volatile("csrw medeleg, zero");
  __asm__ volatile("csrw mideleg, zero");
  __asm__ volatile("csrw hedeleg, zero");
  __asm__ volatile("csrw mie, zero");
  __asm__ volatile("csrw pmpaddr1, %0" ::"r"(~0UL));
  __asm__ volatile("csrw pmpcfg0, %0" ::"r"((PMP_NAPOT | PMP_RWX) << 8));

  /* Software-managed A and D (Svade), no PBMT, no SUM or MXR */
  __asm__ volatile("csrc menvcfg, %0" ::"r"(ENVCFG_ADUE | ENVCFG_PBMTE));
  __asm__ volatile("csrc henvcfg, %0" ::"r"(ENVCFG_ADUE | ENVCFG_PBMTE));
  __asm__ volatile("csrc vsstatus, %0" ::"r"(SSTATUS_SUM | SSTATUS_MXR));

  __asm__ volatile("csrr %0, misa" : "=r"(misa));
  __asm__ volatile("csrr %0, menvcfg" : "=r"(menvcfg));
  __asm__ volatile("csrr %0, henvcfg" : "=r"(henvcfg));
  put_text("ENV");
  put_hex(misa);
  put_hex(menvcfg);
  put_hex(henvcfg);
  put_char('\n');

  int index = 0;
  const char *p = case_text;
  while (p < case_text_end && *p) {
    char key[16];
    uint64_t a, b;
    p = read_word(p, key, sizeof key);
    if (same(key, "satp")) {
      p = read_hex(p, &satp);
      __asm__ volatile("csrw satp, %0" ::"r"(satp));
    } else if (same(key, "vsatp")) {
      p = read_hex(p, &vsatp);
      __asm__ volatile("csrw vsatp, %0" ::"r"(vsatp));
    } else if (same(key, "hgatp")) {
      p = read_hex(p, &a);
      __asm__ volatile("csrw hgatp, %0" ::"r"(a));
    } else if (same(key, "fill")) {
      p = read_hex(p, &a);
      p = read_hex(p, &b);
      for (uint64_t addr = a; addr < b; addr += 8) *(volatile uint64_t *)addr = addr;
    } else if (same(key, "error")) {
      p = read_hex(p, &a);
      set_error_page(a);
    } else if (same(key, "mem")) {
      p = read_hex(p, &a);
      p = read_hex(p, &b);
      *(volatile uint64_t *)a = b;
    } else if (same(key, "access")) {
      char name[4];
      p = read_word(p, name, sizeof name);
      p = read_hex(p, &a);
      int mode = mode_of(name);

      /* U and VU fetch the stub through the user alias when their stage translates */
      uint64_t stub_pc = (uint64_t)load_stub;
      uint64_t atp = mode >= MODE_VS ? vsatp : satp;
      if ((mode == MODE_U || mode == MODE_VU) && (atp >> ATP_MODE_SHIFT) != 0)
        stub_pc = stub_pc - CODE_BASE + USER_CODE_VA;

      run_access(a, (uint64_t)mode, stub_pc);
      uint64_t cause = trap_record[0];
      put_text("R");
      put_hex((uint64_t)index++);
      if (cause >= CAUSE_ECALL_U && cause <= CAUSE_ECALL_VS) {
        put_text(" OK");
        put_hex(trap_record[4]);
      } else {
        put_text(" TRAP");
        put_hex(cause);
        put_hex(trap_record[1]);
        put_hex(trap_record[2]);
        put_hex(trap_record[3]);
      }
      put_char(' ');
      put_text(mode_names[trapped_mode(trap_record[5])]);
      put_char('\n');
    }
    while (p < case_text_end && *p && *p != '\n') p++;
    if (*p == '\n') p++;
  }

  put_text("END\n");
  *TEST_FINISHER = FINISHER_PASS;
  for (;;) {
  }
}
