// Standalone run of a program image on the reference model
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "dor_iss.h"

static void usage(void) {
  fprintf(stderr,
          "usage: dor_iss_run [--large | --small] [--qemu-map] [--trace FILE] [--max STEPS]\n"
          "                   --itcm HEX [--dtcm HEX]\n");
  exit(2);
}

int main(int argc, char **argv) {
  const char *itcm_hex = NULL;
  const char *dtcm_hex = NULL;
  const char *trace_path = NULL;
  unsigned long max_steps = 2000000;
  int small_build = 0;
  int qemu_map = 0;
  dor_map_t map;
  dor_iss_t *iss;
  FILE *trace = NULL;
  unsigned long steps;
  int result = -1;

  for (int i = 1; i < argc; i++) {
    if (!strcmp(argv[i], "--small")) small_build = 1;
    else if (!strcmp(argv[i], "--large")) small_build = 0;
    else if (!strcmp(argv[i], "--qemu-map")) qemu_map = 1;
    else if (!strcmp(argv[i], "--itcm") && i + 1 < argc) itcm_hex = argv[++i];
    else if (!strcmp(argv[i], "--dtcm") && i + 1 < argc) dtcm_hex = argv[++i];
    else if (!strcmp(argv[i], "--trace") && i + 1 < argc) trace_path = argv[++i];
    else if (!strcmp(argv[i], "--max") && i + 1 < argc) max_steps = strtoul(argv[++i], NULL, 0);
    else usage();
  }
  if (!itcm_hex) usage();

  // QEMU's virt machine has RAM only from 0x8000_0000, so the cross-check build moves the TCMs
  dor_iss_default_map(&map, small_build);
  if (qemu_map) {
    map.itcm_base = 0x80000000u;
    map.dtcm_base = 0x80100000u;
    map.devices = 0;
    map.stop_addr = 0x80200000u;
  }
  iss = dor_iss_new(&map);
  if (dor_iss_load_hex(iss, itcm_hex, map.itcm_base) != 0 ||
      (dtcm_hex && dor_iss_load_hex(iss, dtcm_hex, map.dtcm_base) != 0)) {
    fprintf(stderr, "dor_iss_run: cannot load the image\n");
    return 2;
  }
  if (trace_path && !(trace = fopen(trace_path, "w"))) {
    fprintf(stderr, "dor_iss_run: cannot write %s\n", trace_path);
    return 2;
  }

  for (steps = 0; steps < max_steps; steps++) {
    dor_commit_t rec;
    dor_iss_step(iss, (uint32_t)steps, &rec);
    dor_iss_commit(iss, (uint32_t)steps);
    if (trace) {
      const dor_arch_t *arch = dor_iss_arch(iss);
      fprintf(trace, "%08x", rec.pc);
      for (int r = 1; r < 32; r++) fprintf(trace, " %08x", arch->x[r]);
      if (rec.trap) fprintf(trace, " trap %x %08x", rec.cause, rec.tval);
      fprintf(trace, "\n");
    }
    if (rec.store && rec.store_addr == map.stop_addr) {
      result = (int)rec.store_data;
      steps++;
      break;
    }
  }
  if (trace) fclose(trace);

  if (result == 1) {
    printf("PASS after %lu instructions\n", steps);
    return 0;
  }
  if (result < 0) printf("FAIL: no result after %lu instructions\n", steps);
  else printf("FAIL: code 0x%x after %lu instructions\n", (unsigned)result, steps);
  return 1;
}
