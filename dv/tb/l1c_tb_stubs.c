/* Model calls of the timing lanes, until the model has them */

#include <stdio.h>

#ifdef __cplusplus
extern "C" {
#endif

/* Answer for a model without the timing lanes, so that the testbench links. Each stub says so,
 * and the testbench fails any test that needs the answer. */
int l1c_tb_stub_calls = 0;

__attribute__((weak)) void l1c_model_set_oot(int mean_percent, int reject) {
  (void)mean_percent;
  (void)reject;
  l1c_tb_stub_calls++;
  fprintf(stderr, "[tb] model without l1c_model_set_oot\n");
}

__attribute__((weak)) void l1c_model_fill_timing(int on) {
  (void)on;
  l1c_tb_stub_calls++;
  fprintf(stderr, "[tb] model without l1c_model_fill_timing\n");
}

__attribute__((weak)) int l1c_model_frame_counts(int *flagged_ecal, int *flagged_hcal,
                                                 int *rejected_ecal, int *rejected_hcal,
                                                 int *rho_moved) {
  *flagged_ecal = 0;
  *flagged_hcal = 0;
  *rejected_ecal = 0;
  *rejected_hcal = 0;
  *rho_moved = 0;
  if (l1c_tb_stub_calls++ == 0) fprintf(stderr, "[tb] model without l1c_model_frame_counts\n");
  return 0;
}

__attribute__((weak)) void l1c_model_study_report(void) {
  l1c_tb_stub_calls++;
  fprintf(stderr, "[tb] model without l1c_model_study_report\n");
}

int l1c_tb_stubs_used(void) { return l1c_tb_stub_calls; }

#ifdef __cplusplus
}
#endif
