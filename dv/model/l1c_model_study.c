/* Out-of-time pileup study */
#include <math.h>
#include <stdlib.h>
#include <string.h>

#include "l1c_model_int.h"

/* Pairs each truth object with the highest free object of the list within one tower, and adds
 * the rest of the list above the floor as extras */
static void match_class(l1c_study *study, int cls, int on, const l1c_object *truth, int truth_count,
                        const l1c_object *list, int count) {
  int used[L1C_MAX_OBJECTS] = {0};
  for (int i = 0; i < truth_count; i++) {
    if (truth[i].et <= L1C_STUDY_MIN_ET) continue;
    int best = -1;
    for (int j = 0; j < count; j++)
      if (!used[j] && abs(list[j].eta - truth[i].eta) <= 1 && abs(list[j].phi - truth[i].phi) <= 1 &&
          (best < 0 || list[j].et > list[best].et))
        best = j;
    if (best < 0) continue;
    used[best] = 1;
    study->matched[on][cls]++;
    study->excess[on][cls] += list[best].et - truth[i].et;
  }
  for (int j = 0; j < count; j++)
    if (!used[j] && list[j].et > L1C_STUDY_MIN_ET) study->extra[on][cls]++;
}

static void residuals(l1c_study *study, int cls, int on, const l1c_object *list, int count) {
  for (int i = 0; i < count; i++) {
    if (list[i].et <= L1C_STUDY_MIN_ET) continue;
    double residual = fabs(list[i].et - list[i].et_double);
    study->residual_objects[on][cls]++;
    if (residual <= fmax(1.0, 0.01 * list[i].et_double)) study->residual_within[on][cls]++;
    if (residual > study->residual_worst[on][cls]) study->residual_worst[on][cls] = residual;
  }
}

/* Evaluates one crossing three times: the in-time towers, and every tower with rejection off
 * and as params sets it */
void l1c_study_crossing(l1c_study *study, const l1c_params *params, const l1c_scene *scene,
                        uint64_t seq) {
  static l1c_global_grid grid, in_time;
  static l1c_timing_grid timing_grid;
  static uint16_t raw[L1C_ROWS][L1C_COLS], raw_in_time[L1C_ROWS][L1C_COLS];
  static uint8_t timing[L1C_ROWS][L1C_COLS];
  static l1c_result truth, result;
  l1c_scene_draw_timing(scene, seq, grid, timing_grid, in_time);
  l1c_chip_view(grid, scene->quadrant, scene->side, raw);
  l1c_chip_view(in_time, scene->quadrant, scene->side, raw_in_time);
  l1c_chip_timing(timing_grid, scene->quadrant, scene->side, timing);
  l1c_evaluate(params, scene->quadrant, scene->side, raw_in_time, &truth);
  study->crossings++;
  for (int i = 0; i < truth.jet_count; i++) study->truth[0] += truth.jet[i].et > L1C_STUDY_MIN_ET;
  for (int i = 0; i < truth.eg_count; i++) study->truth[1] += truth.eg[i].et > L1C_STUDY_MIN_ET;

  l1c_params off = *params;
  off.reject_mask[0] = off.reject_mask[1] = 0;
  for (int on = 0; on < 2; on++) {
    l1c_evaluate_timing(on ? params : &off, scene->quadrant, scene->side, raw, timing, &result);
    match_class(study, 0, on, truth.jet, truth.jet_count, result.jet, result.jet_count);
    match_class(study, 1, on, truth.eg, truth.eg_count, result.eg, result.eg_count);
    residuals(study, 0, on, result.jet, result.jet_count);
    residuals(study, 1, on, result.eg, result.eg_count);
  }
}

void l1c_study_print(const l1c_study *study, FILE *out) {
  static const char *const names[2] = {"jets", "e/gamma"};
  fprintf(out, "out-of-time study, %ld crossings, objects above 20 GeV against the in-time truth\n",
          study->crossings);
  fprintf(out, "  %-8s %-9s %7s %8s %8s %12s %10s %9s\n", "class", "rejection", "truth", "matched",
          "extra", "excess GeV", "residual", "worst");
  for (int cls = 0; cls < 2; cls++)
    for (int on = 0; on < 2; on++) {
      long matched = study->matched[on][cls], objects = study->residual_objects[on][cls];
      double excess = matched ? 0.5 * study->excess[on][cls] / (double)matched : 0.0;
      double within = objects ? 100.0 * (double)study->residual_within[on][cls] / (double)objects : 100.0;
      fprintf(out, "  %-8s %-9s %7ld %8ld %8ld %12.3f %9.2f%% %9.3f\n", names[cls], on ? "on" : "off",
              study->truth[cls], matched, study->extra[on][cls], excess, within,
              study->residual_worst[on][cls]);
    }
}
