// Print the expansion of every compressed encoding

#include <stdio.h>

#include "lvf_model.h"

int main(void) {
  for (unsigned value = 0; value < 65536; value++) {
    uint32_t inst;
    if ((value & 3) == 3) continue;
    if (rvc_expand(value, &inst))
      printf("%04x %08x\n", value, inst);
    else
      printf("%04x -\n", value);
  }
  return 0;
}
