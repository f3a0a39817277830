// Store-to-load forwarding from several partially overlapping stores, in
// tight sequences; the shadow gives the expected bytes
#include "shadow.h"

#define ITERATIONS 100

static uint8_t buffer[64] ALIGNED(64);
static uint8_t shadow[64];

#define PUT(offset, size, value) shadow_put(shadow, base + (offset), size, value)
#define GET(offset, size, sign) shadow_get(shadow, base + (offset), size, sign)

// sd, sb, then ld over both
static int sequence1(unsigned base, uint64_t a, uint64_t b) {
  uint64_t r;
  __asm__ volatile(
      "sd %[a], 0(%[p])\n\t"
      "sb %[b], 3(%[p])\n\t"
      "ld %[r], 0(%[p])"
      : [r] "=&r"(r)
      : [p] "r"(buffer + base), [a] "r"(a), [b] "r"(b)
      : "memory");
  PUT(0, 8, a);
  PUT(3, 1, b);
  return r != GET(0, 8, 0);
}

// two words make the doubleword
static int sequence2(unsigned base, uint64_t a, uint64_t b) {
  uint64_t r;
  __asm__ volatile(
      "sw %[a], 0(%[p])\n\t"
      "sw %[b], 4(%[p])\n\t"
      "ld %[r], 0(%[p])"
      : [r] "=&r"(r)
      : [p] "r"(buffer + base), [a] "r"(a), [b] "r"(b)
      : "memory");
  PUT(0, 4, a);
  PUT(4, 4, b);
  return r != GET(0, 8, 0);
}

// four halfwords
static int sequence3(unsigned base, uint64_t a, uint64_t b, uint64_t c, uint64_t d) {
  uint64_t r;
  __asm__ volatile(
      "sh %[a], 0(%[p])\n\t"
      "sh %[b], 2(%[p])\n\t"
      "sh %[c], 4(%[p])\n\t"
      "sh %[d], 6(%[p])\n\t"
      "ld %[r], 0(%[p])"
      : [r] "=&r"(r)
      : [p] "r"(buffer + base), [a] "r"(a), [b] "r"(b), [c] "r"(c), [d] "r"(d)
      : "memory");
  PUT(0, 2, a);
  PUT(2, 2, b);
  PUT(4, 2, c);
  PUT(6, 2, d);
  return r != GET(0, 8, 0);
}

// three stores, one of them a halfword at an odd offset, under one word load
static int sequence4(unsigned base, uint64_t a, uint64_t b, uint64_t c) {
  uint64_t r;
  __asm__ volatile(
      "sd %[a], 0(%[p])\n\t"
      "sh %[b], 1(%[p])\n\t"
      "sw %[c], 4(%[p])\n\t"
      "lw %[r], 2(%[p])"
      : [r] "=&r"(r)
      : [p] "r"(buffer + base), [a] "r"(a), [b] "r"(b), [c] "r"(c)
      : "memory");
  PUT(0, 8, a);
  PUT(1, 2, b);
  PUT(4, 4, c);
  return r != GET(2, 4, 1);
}

// eight bytes
static int sequence5(unsigned base, uint64_t a, uint64_t b, uint64_t c, uint64_t d) {
  uint64_t r;
  __asm__ volatile(
      "sb %[a], 0(%[p])\n\t"
      "sb %[b], 1(%[p])\n\t"
      "sb %[c], 2(%[p])\n\t"
      "sb %[d], 3(%[p])\n\t"
      "sb %[d], 4(%[p])\n\t"
      "sb %[c], 5(%[p])\n\t"
      "sb %[b], 6(%[p])\n\t"
      "sb %[a], 7(%[p])\n\t"
      "ld %[r], 0(%[p])"
      : [r] "=&r"(r)
      : [p] "r"(buffer + base), [a] "r"(a), [b] "r"(b), [c] "r"(c), [d] "r"(d)
      : "memory");
  PUT(0, 1, a);
  PUT(1, 1, b);
  PUT(2, 1, c);
  PUT(3, 1, d);
  PUT(4, 1, d);
  PUT(5, 1, c);
  PUT(6, 1, b);
  PUT(7, 1, a);
  return r != GET(0, 8, 0);
}

// narrow loads of parts of two stores
static int sequence6(unsigned base, uint64_t a, uint64_t b) {
  uint64_t r, s, t;
  __asm__ volatile(
      "sd %[a], 0(%[p])\n\t"
      "sw %[b], 4(%[p])\n\t"
      "lhu %[r], 4(%[p])\n\t"
      "lb %[s], 7(%[p])\n\t"
      "lwu %[t], 2(%[p])"
      : [r] "=&r"(r), [s] "=&r"(s), [t] "=&r"(t)
      : [p] "r"(buffer + base), [a] "r"(a), [b] "r"(b)
      : "memory");
  PUT(0, 8, a);
  PUT(4, 4, b);
  return (r != GET(4, 2, 0)) | (s != GET(7, 1, 1)) | (t != GET(2, 4, 0));
}

// two doublewords, loads on either side of the boundary
static int sequence7(unsigned base, uint64_t a, uint64_t b) {
  uint64_t r, s, t;
  __asm__ volatile(
      "sw %[a], 4(%[p])\n\t"
      "sd %[b], 8(%[p])\n\t"
      "ld %[r], 8(%[p])\n\t"
      "lw %[s], 4(%[p])\n\t"
      "lh %[t], 6(%[p])"
      : [r] "=&r"(r), [s] "=&r"(s), [t] "=&r"(t)
      : [p] "r"(buffer + base), [a] "r"(a), [b] "r"(b)
      : "memory");
  PUT(4, 4, a);
  PUT(8, 8, b);
  return (r != GET(8, 8, 0)) | (s != GET(4, 4, 1)) | (t != GET(6, 2, 1));
}

// same address twice, the younger store wins
static int sequence8(unsigned base, uint64_t a, uint64_t b) {
  uint64_t r;
  __asm__ volatile(
      "sd %[a], 0(%[p])\n\t"
      "sd %[b], 0(%[p])\n\t"
      "ld %[r], 0(%[p])"
      : [r] "=&r"(r)
      : [p] "r"(buffer + base), [a] "r"(a), [b] "r"(b)
      : "memory");
  PUT(0, 8, a);
  PUT(0, 8, b);
  return r != GET(0, 8, 0);
}

// store, load, store, load
static int sequence9(unsigned base, uint64_t a, uint64_t b) {
  uint64_t r, s;
  __asm__ volatile(
      "sb %[a], 7(%[p])\n\t"
      "lb %[r], 7(%[p])\n\t"
      "sh %[b], 6(%[p])\n\t"
      "lh %[s], 6(%[p])"
      : [r] "=&r"(r), [s] "=&r"(s)
      : [p] "r"(buffer + base), [a] "r"(a), [b] "r"(b)
      : "memory");
  PUT(7, 1, a);
  uint64_t first = GET(7, 1, 1);
  PUT(6, 2, b);
  return (r != first) | (s != GET(6, 2, 1));
}

// store data arrives late, behind a multiply
static int sequence10(unsigned base, uint64_t a, uint64_t b) {
  uint64_t r, product;
  __asm__ volatile(
      "mul %[m], %[a], %[b]\n\t"
      "sw %[m], 4(%[p])\n\t"
      "ld %[r], 0(%[p])"
      : [r] "=&r"(r), [m] "=&r"(product)
      : [p] "r"(buffer + base), [a] "r"(a), [b] "r"(b)
      : "memory");
  PUT(4, 4, a * b);
  return r != GET(0, 8, 0);
}

// narrow loads inside one doubleword store
static int sequence11(unsigned base, uint64_t a) {
  uint64_t r, s, t;
  __asm__ volatile(
      "sd %[a], 0(%[p])\n\t"
      "lw %[r], 4(%[p])\n\t"
      "lhu %[s], 2(%[p])\n\t"
      "lbu %[t], 5(%[p])"
      : [r] "=&r"(r), [s] "=&r"(s), [t] "=&r"(t)
      : [p] "r"(buffer + base), [a] "r"(a)
      : "memory");
  PUT(0, 8, a);
  return (r != GET(4, 4, 1)) | (s != GET(2, 2, 0)) | (t != GET(5, 1, 0));
}

// load half from an older store, half from the cache
static int sequence12(unsigned base, uint64_t a, uint64_t b) {
  uint64_t r, s;
  __asm__ volatile(
      "sh %[a], 6(%[p])\n\t"
      "sd %[b], 8(%[p])\n\t"
      "lwu %[r], 4(%[p])\n\t"
      "ld %[s], 8(%[p])"
      : [r] "=&r"(r), [s] "=&r"(s)
      : [p] "r"(buffer + base), [a] "r"(a), [b] "r"(b)
      : "memory");
  PUT(6, 2, a);
  PUT(8, 8, b);
  return (r != GET(4, 4, 0)) | (s != GET(8, 8, 0));
}

// nested narrow stores, load, then a covering store and a load
static int sequence13(unsigned base, uint64_t a, uint64_t b, uint64_t c, uint64_t d) {
  uint64_t r, s;
  __asm__ volatile(
      "sw %[a], 0(%[p])\n\t"
      "sh %[b], 2(%[p])\n\t"
      "sb %[c], 3(%[p])\n\t"
      "ld %[r], 0(%[p])\n\t"
      "sd %[d], 0(%[p])\n\t"
      "lw %[s], 0(%[p])"
      : [r] "=&r"(r), [s] "=&r"(s)
      : [p] "r"(buffer + base), [a] "r"(a), [b] "r"(b), [c] "r"(c), [d] "r"(d)
      : "memory");
  PUT(0, 4, a);
  PUT(2, 2, b);
  PUT(3, 1, c);
  uint64_t first = GET(0, 8, 0);
  PUT(0, 8, d);
  return (r != first) | (s != GET(0, 4, 1));
}

// stores leave a byte hole that comes from the cache
static int sequence14(unsigned base, uint64_t a, uint64_t b, uint64_t c) {
  uint64_t r;
  __asm__ volatile(
      "sh %[a], 0(%[p])\n\t"
      "sw %[b], 4(%[p])\n\t"
      "sb %[c], 2(%[p])\n\t"
      "ld %[r], 0(%[p])"
      : [r] "=&r"(r)
      : [p] "r"(buffer + base), [a] "r"(a), [b] "r"(b), [c] "r"(c)
      : "memory");
  PUT(0, 2, a);
  PUT(4, 4, b);
  PUT(2, 1, c);
  return r != GET(0, 8, 0);
}

int main(void) {
  uint64_t seed = 99;
  int failures = 0;
  for (unsigned i = 0; i < ITERATIONS; i++) {
    unsigned base = (i % 7) * 8;
    uint64_t a = pattern(lcg_next(&seed));
    uint64_t b = pattern(lcg_next(&seed));
    uint64_t c = pattern(lcg_next(&seed));
    uint64_t d = pattern(lcg_next(&seed));

    failures += sequence1(base, a, b);
    failures += sequence2(base, b, c);
    failures += sequence3(base, a, b, c, d);
    failures += sequence4(base, d, c, b);
    failures += sequence5(base, a, b, c, d);
    failures += sequence6(base, c, a);
    failures += sequence7(base, b, d);
    failures += sequence8(base, a, c);
    failures += sequence9(base, d, a);
    failures += sequence10(base, a, b);
    failures += sequence11(base, c);
    failures += sequence12(base, d, b);
    failures += sequence13(base, a, b, c, d);
    failures += sequence14(base, b, c, a);
  }
  return failures != 0;
}
