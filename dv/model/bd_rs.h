// RS(544,514) reference codec
#ifndef BD_RS_H
#define BD_RS_H

#include <stdint.h>

#ifdef __cplusplus
extern "C" {
#endif

#define BD_RS_N 544
#define BD_RS_K 514
#define BD_RS_NSYM 30
#define BD_RS_T 15

void bd_rs_init(void);
uint16_t bd_gf_mul(uint16_t a, uint16_t b);
uint16_t bd_gf_pow(int e);
void bd_rs_encode(const uint16_t *msg, uint16_t *cw);
int bd_rs_syndromes(const uint16_t *cw, uint16_t *syn);
int bd_rs_decode(uint16_t *cw, int *err_pos, int max_pos);

#ifdef __cplusplus
}
#endif

#endif
