// ============================================================================
// glj_regs_dpi.c
// Register header constants as DPI-C tables
// ============================================================================

// The header goes first, so it must compile on its own.
#ifndef GLJ_REGS_STUB
#include "glj_regs.h"
#endif

#include <stddef.h>
#include <stdint.h>

// ============================================================================
// Tables
// ============================================================================

struct glj_regs_constant {
  const char *name;
  long long value;
};

struct glj_regs_field {
  const char *name;
  uint32_t (*get)(uint32_t word);
  uint32_t (*prep)(uint32_t value);
};

#ifndef GLJ_REGS_STUB

// Object-like header macros and the fields with _LSB, _WIDTH and _MASK, both
// listed from the header text by scripts/regs_list.py
#define GLJ_REGS_CONSTANT(name) {#name, (long long)(name)},
static const struct glj_regs_constant constants[] = {
#include "glj_regs_constants.inc"
    {NULL, 0}};
#undef GLJ_REGS_CONSTANT

#define GLJ_REGS_FIELD(field)                                                  \
  static uint32_t field##_get(uint32_t word) {                                 \
    return GLJ_FIELD_GET(field, word);                                         \
  }                                                                            \
  static uint32_t field##_prep(uint32_t value) {                               \
    return GLJ_FIELD_PREP(field, value);                                       \
  }
#include "glj_regs_fields.inc"
#undef GLJ_REGS_FIELD

#define GLJ_REGS_FIELD(field) {#field, field##_get, field##_prep},
static const struct glj_regs_field fields[] = {
#include "glj_regs_fields.inc"
    {NULL, NULL, NULL}};
#undef GLJ_REGS_FIELD

static const char error[] = "";

#else

// Built only when the strict compile of the header failed
static const struct glj_regs_constant constants[] = {{NULL, 0}};
static const struct glj_regs_field fields[] = {{NULL, NULL, NULL}};
static const char error[] =
    "sw/glj_regs.h fails the strict C99 compile, see gcc.log beside the "
    "generated lists";

#endif

// ============================================================================
// DPI-C functions
// ============================================================================

const char *glj_regs_error(void);
int glj_regs_constant_count(void);
const char *glj_regs_constant_name(int index);
long long glj_regs_constant_value(int index);
int glj_regs_field_count(void);
const char *glj_regs_field_name(int index);
int glj_regs_field_get(int index, int word);
int glj_regs_field_prep(int index, int value);
int glj_regs_ch_reg(int channel, int offset);

const char *glj_regs_error(void) { return error; }

int glj_regs_constant_count(void) {
  return (int)(sizeof constants / sizeof constants[0]) - 1;
}

const char *glj_regs_constant_name(int index) { return constants[index].name; }

long long glj_regs_constant_value(int index) { return constants[index].value; }

int glj_regs_field_count(void) {
  return (int)(sizeof fields / sizeof fields[0]) - 1;
}

const char *glj_regs_field_name(int index) { return fields[index].name; }

int glj_regs_field_get(int index, int word) {
  return (int)fields[index].get((uint32_t)word);
}

int glj_regs_field_prep(int index, int value) {
  return (int)fields[index].prep((uint32_t)value);
}

int glj_regs_ch_reg(int channel, int offset) {
#ifndef GLJ_REGS_STUB
  return (int)GLJ_CH_REG(channel, offset);
#else
  (void)channel;
  (void)offset;
  return 0;
#endif
}
