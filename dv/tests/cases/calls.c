/* Calls, returns, recursion and indirect calls */

typedef long (*operation_t)(long, long);

static long __attribute__((noinline)) add(long a, long b) { return a + b; }
static long __attribute__((noinline)) sub(long a, long b) { return a - b; }
static long __attribute__((noinline)) mix(long a, long b) { return (a ^ b) + (a >> 3); }
static long __attribute__((noinline)) twice(long a, long b) { return add(a, a) + sub(b, a); }

static volatile operation_t operations[4] = {add, sub, mix, twice};

/* Recursion deeper than the return stack */
static long __attribute__((noinline)) depth(long n) {
  if (n == 0) return 1;
  return depth(n - 1) + (n & 3);
}

static long __attribute__((noinline)) fibonacci(long n) {
  return n < 2 ? n : fibonacci(n - 1) + fibonacci(n - 2);
}

/* A switch that compiles to a jump table */
static long __attribute__((noinline)) select_case(long key, long value) {
  switch (key & 7) {
    case 0: return value + 3;
    case 1: return value * 5;
    case 2: return value - 7;
    case 3: return value ^ 0x55;
    case 4: return value << 2;
    case 5: return value >> 1;
    case 6: return value | 0x100;
    default: return value & 0xff;
  }
}

int main(void) {
  long total = 0;
  for (long i = 0; i < 60; i++) {
    total += operations[i & 3](i, total & 0xffff);
    total += select_case(i * 7, i);
  }
  total += depth(40);
  total += depth(70);
  total += fibonacci(14);
  return total == 0;
}
