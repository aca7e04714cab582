/* Register header check */

#include <stdio.h>

#include "apv_regs.h"

static int failures;

static void expect(int condition, const char *what)
{
  if (!condition) {
    printf("apv_regs_h_test: ERROR %s\n", what);
    failures++;
  }
}

int main(void)
{
  printf("apv_regs_h_test: float factor encodings\n");
  expect(APV_FP_3_0 == 0x0Cu, "3.0 is not 0x0C");
  expect(APV_FP_4_0 == 0x10u, "4.0 is not 0x10");
  expect(APV_FP_6_0 == 0x14u, "6.0 is not 0x14");
  expect(APV_FP_2_5 == 0x0Au, "2.5 is not 0x0A");
  expect(APV_FP_20_0 == 0x22u, "20.0 is not 0x22");
  expect(APV_FP_RADIUS_MAX == 0x17u, "7.5 is not 0x17");
  expect(APV_FP_BIRTH_RADIUS_MAX == 0x24u, "24.0 is not 0x24");
  expect(apv_fp_encode(7, -1) == 0x7Fu, "negative exponent encoding");
  expect(apv_fp_value(0x0Cu) == 3.0, "decode of 0x0C");
  expect(apv_fp_value(0x24u) == 24.0, "decode of 0x24");
  expect(apv_fp_value(APV_FP_BIRTH_RADIUS_MAX) == 24.0, "largest birth radius is not 24 pixels");
  expect(apv_fp_value(APV_FP(0, -8)) == 1.0 / 256.0, "decode of 2^-8");

  printf("apv_regs_h_test: reset values\n");
  expect(APV_GEOM0_RESET == 0x04000500u, "GEOM0 reset");
  expect(APV_GEOM1_RESET == 0x00000040u, "GEOM1 reset");
  expect(APV_DETECT0_RESET == 0x00180021u, "DETECT0 reset");
  expect(APV_DETECT1_RESET == 0x0014100Cu, "DETECT1 reset");
  expect(APV_LINK0_RESET == 0x00220A14u, "LINK0 reset");
  expect(APV_LINK1_RESET == 0x00000104u, "LINK1 reset");
  expect(APV_STAT_DROP_LATE == 0x6Cu, "late drop counter offset");
  expect(APV_STAT_ACCT_LOST == 0x88u, "last counter offset");

  printf("apv_regs_h_test: identification and interrupt bits\n");
  expect(APV_ID_VALUE == 0x41505610u, "ID value");
  expect((APV_ID_VALUE & APV_ID_MAJOR_MASK) >> APV_ID_MAJOR_SHIFT == 1u, "major version");
  expect((APV_ID_VALUE & APV_ID_MINOR_MASK) >> APV_ID_MINOR_SHIFT == 0u, "minor version");
  expect(APV_IRQ_ACCT_LOST == 0x10u, "accounting lost bit");
  expect(APV_IRQ_ALL == 0x1Fu, "all interrupt bits");

  if (failures == 0) {
    printf("PASS apv_regs_h_test\n");
    return 0;
  }
  printf("FAIL apv_regs_h_test: %d errors\n", failures);
  return 1;
}
