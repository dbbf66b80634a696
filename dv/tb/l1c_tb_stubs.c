/* Model call of every timing bit set, until the model has it */

#include <stdio.h>

#ifdef __cplusplus
extern "C" {
#endif

/* Answer for a model without the call, so that the testbench links. The stub says so, and the
 * testbench fails any test that uses it. */
int l1c_tb_stub_calls = 0;

__attribute__((weak)) void l1c_model_fill_timing(int on) {
  (void)on;
  l1c_tb_stub_calls++;
  fprintf(stderr, "[tb] model without l1c_model_fill_timing\n");
}

int l1c_tb_stubs_used(void) { return l1c_tb_stub_calls; }

#ifdef __cplusplus
}
#endif
