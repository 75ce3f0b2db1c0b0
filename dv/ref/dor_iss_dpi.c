// DPI-C entry points of the reference model; one model per simulation
#include "dor_iss.h"

static dor_iss_t *model;

int dor_iss_dpi_init(int small_build) {
  dor_map_t map;
  dor_iss_free(model);
  dor_iss_default_map(&map, small_build);
  model = dor_iss_new(&map);
  return model != 0;
}

int dor_iss_dpi_load_hex(const char *path, unsigned int base) {
  return dor_iss_load_hex(model, path, base);
}

int dor_iss_dpi_mem_write(unsigned int addr, unsigned int word) {
  return dor_iss_mem_write(model, addr, word);
}

unsigned int dor_iss_dpi_mem_read(unsigned int addr) {
  unsigned int word = 0;
  dor_iss_mem_read(model, addr, &word);
  return word;
}

void dor_iss_dpi_reset(void) {
  dor_iss_reset(model);
}

void dor_iss_dpi_push_dev(unsigned int value) {
  dor_iss_push_dev(model, value);
}

void dor_iss_dpi_set_irq(unsigned int id) {
  dor_iss_set_irq(model, id);
}

void dor_iss_dpi_set_load_fault(void) {
  dor_iss_set_load_fault(model);
}

void dor_iss_dpi_step(unsigned int tag, unsigned int *words) {
  dor_commit_t rec;
  dor_iss_step(model, tag, &rec);
  dor_iss_pack(&rec, words);
}

int dor_iss_dpi_commit(unsigned int tag) {
  return dor_iss_commit(model, tag);
}

int dor_iss_dpi_rollback(void) {
  return dor_iss_rollback(model);
}

int dor_iss_dpi_pending(void) {
  return dor_iss_pending(model);
}

unsigned int dor_iss_dpi_reg(int index) {
  return dor_iss_arch(model)->x[index & 31];
}

unsigned int dor_iss_dpi_pc(void) {
  return dor_iss_arch(model)->pc;
}
