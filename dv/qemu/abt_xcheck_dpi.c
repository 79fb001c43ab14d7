/* Exit status of the QEMU cross-check */
#include <stdio.h>
#include <stdlib.h>

#ifdef __cplusplus
extern "C" {
#endif

void abt_xcheck_exit(int code) {
  fflush(stdout);
  exit(code);
}

#ifdef __cplusplus
}
#endif
