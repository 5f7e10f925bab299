/* ============================================================================
 * kernel.c : mixed integer workload with a checksum, for the core and QEMU
 * ========================================================================== */

#include <stdint.h>

#define ELEMS 96
#define DIM   8

static uint64_t lcg_state = 0x2545f4914f6cdd1dULL;

static uint64_t lcg_next(void)
{
  lcg_state = lcg_state * 6364136223846793005ULL + 1442695040888963407ULL;
  return lcg_state >> 11;
}

static int64_t values[ELEMS];
static int64_t mat_a[DIM][DIM];
static int64_t mat_b[DIM][DIM];
static int64_t mat_c[DIM][DIM];
static uint8_t bytes[256];

static void sort_values(void)
{
  for (int i = 1; i < ELEMS; i++) {
    int64_t key = values[i];
    int j = i - 1;
    while (j >= 0 && values[j] > key) {
      values[j + 1] = values[j];
      j--;
    }
    values[j + 1] = key;
  }
}

static uint64_t matrix(void)
{
  uint64_t sum = 0;
  for (int i = 0; i < DIM; i++)
    for (int j = 0; j < DIM; j++) {
      int64_t acc = 0;
      for (int k = 0; k < DIM; k++)
        acc += mat_a[i][k] * mat_b[k][j];
      mat_c[i][j] = acc;
      sum ^= (uint64_t)acc + (uint64_t)(i * DIM + j);
    }
  return sum;
}

static uint32_t crc32(const uint8_t *data, int len)
{
  uint32_t crc = 0xffffffffu;
  for (int i = 0; i < len; i++) {
    crc ^= data[i];
    for (int b = 0; b < 8; b++)
      crc = (crc >> 1) ^ (0xedb88320u & (uint32_t)-(int32_t)(crc & 1));
  }
  return ~crc;
}

static uint64_t divisions(void)
{
  uint64_t sum = 0;
  for (int i = 0; i < 40; i++) {
    int64_t n = (int64_t)lcg_next() - (int64_t)(1ULL << 51);
    int64_t d = (int64_t)(lcg_next() & 0xffff) - 0x8000;
    int32_t n32 = (int32_t)n;
    int32_t d32 = (int32_t)d;
    if (d == 0)
      d = 7;
    if (d32 == 0)
      d32 = 3;
    sum += (uint64_t)(n / d) + (uint64_t)(n % d);
    sum += (uint64_t)((uint64_t)n / (uint64_t)d) ^ (uint64_t)((uint64_t)n % (uint64_t)d);
    sum += (uint64_t)(int64_t)(n32 / d32) + (uint64_t)(int64_t)(n32 % d32);
    sum += (uint64_t)((uint32_t)n32 / (uint32_t)d32);
  }
  return sum;
}

static uint64_t mulhigh(void)
{
  uint64_t sum = 0;
  for (int i = 0; i < 40; i++) {
    uint64_t a = lcg_next() << 11 | (uint64_t)i;
    uint64_t b = lcg_next() << 7;
    sum += (uint64_t)(((__uint128_t)a * b) >> 64);
    sum ^= (uint64_t)(((__int128_t)(int64_t)a * (int64_t)b) >> 64);
    sum += (uint64_t)(((__int128_t)(int64_t)a * (__int128_t)(__uint128_t)b) >> 64);
  }
  return sum;
}

static int ackermann(int m, int n)
{
  if (m == 0)
    return n + 1;
  if (n == 0)
    return ackermann(m - 1, 1);
  return ackermann(m - 1, ackermann(m, n - 1));
}

uint64_t checksum(void)
{
  uint64_t sum = 0;

  for (int i = 0; i < ELEMS; i++)
    values[i] = (int64_t)lcg_next() - (int64_t)(1ULL << 52);
  sort_values();
  for (int i = 0; i < ELEMS; i++)
    sum = sum * 31 + (uint64_t)values[i];

  for (int i = 0; i < DIM; i++)
    for (int j = 0; j < DIM; j++) {
      mat_a[i][j] = (int64_t)(lcg_next() & 0xfffff) - 0x80000;
      mat_b[i][j] = (int64_t)(lcg_next() & 0xfff);
    }
  sum += matrix();

  for (int i = 0; i < 256; i++)
    bytes[i] = (uint8_t)lcg_next();
  sum ^= crc32(bytes, 256);

  sum += divisions();
  sum += mulhigh();
  sum += (uint64_t)ackermann(2, 3);
  return sum;
}

#ifdef NK_QEMU

static long sys_call(long number, long a0, long a1, long a2)
{
  register long x10 __asm__("a0") = a0;
  register long x11 __asm__("a1") = a1;
  register long x12 __asm__("a2") = a2;
  register long x17 __asm__("a7") = number;
  __asm__ volatile("ecall" : "+r"(x10) : "r"(x11), "r"(x12), "r"(x17) : "memory");
  return x10;
}

void _start(void)
{
  char text[19];
  uint64_t value = checksum();
  text[0] = '0';
  text[1] = 'x';
  for (int i = 0; i < 16; i++)
    text[2 + i] = "0123456789abcdef"[(value >> (60 - 4 * i)) & 15];
  text[18] = '\n';
  sys_call(64, 1, (long)text, 19);
  sys_call(93, 0, 0, 0);
  for (;;)
    ;
}

#else

extern volatile uint64_t tohost;

void kernel_main(void)
{
  tohost = (checksum() == (uint64_t)EXPECTED) ? 1 : 3;
  for (;;)
    ;
}

#endif
