// RS(544,514) reference codec

#include <string.h>
#include "bd_rs.h"

#ifdef __cplusplus
extern "C" {
#endif

#define GF_SIZE 1024
#define GF_ORDER 1023
#define GF_POLY 0x46F

static uint16_t gf_exp[2 * GF_ORDER];
static int gf_log[GF_SIZE];
static uint16_t rs_gen[BD_RS_NSYM + 1];
static int rs_ready;

// Build log tables and the generator
void bd_rs_init(void)
{
    if (rs_ready)
        return;
    uint16_t x = 1;
    for (int i = 0; i < GF_ORDER; i++) {
        gf_exp[i] = x;
        gf_exp[i + GF_ORDER] = x;
        gf_log[x] = i;
        x <<= 1;
        if (x & GF_SIZE)
            x ^= GF_POLY;
    }
    gf_log[0] = -1;

    // g(x) = prod (x - alpha^i), i = 1..30, highest power first
    memset(rs_gen, 0, sizeof(rs_gen));
    rs_gen[0] = 1;
    for (int i = 1; i <= BD_RS_NSYM; i++) {
        uint16_t root = gf_exp[i];
        for (int j = i; j > 0; j--)
            rs_gen[j] ^= bd_gf_mul(rs_gen[j - 1], root);
    }
    rs_ready = 1;
}

uint16_t bd_gf_mul(uint16_t a, uint16_t b)
{
    if (!a || !b)
        return 0;
    return gf_exp[gf_log[a] + gf_log[b]];
}

uint16_t bd_gf_pow(int e)
{
    e %= GF_ORDER;
    if (e < 0)
        e += GF_ORDER;
    return gf_exp[e];
}

static uint16_t gf_inv(uint16_t a)
{
    return gf_exp[GF_ORDER - gf_log[a]];
}

// Systematic encode, symbol 0 first
void bd_rs_encode(const uint16_t *msg, uint16_t *cw)
{
    uint16_t rem[BD_RS_NSYM];
    memset(rem, 0, sizeof(rem));
    for (int s = 0; s < BD_RS_K; s++) {
        uint16_t fb = msg[s] ^ rem[0];
        memmove(rem, rem + 1, (BD_RS_NSYM - 1) * sizeof(uint16_t));
        rem[BD_RS_NSYM - 1] = 0;
        if (fb)
            for (int j = 0; j < BD_RS_NSYM; j++)
                rem[j] ^= bd_gf_mul(fb, rs_gen[j + 1]);
    }
    memcpy(cw, msg, BD_RS_K * sizeof(uint16_t));
    memcpy(cw + BD_RS_K, rem, sizeof(rem));
}

// Return nonzero when any syndrome is nonzero
int bd_rs_syndromes(const uint16_t *cw, uint16_t *syn)
{
    int nz = 0;
    for (int j = 1; j <= BD_RS_NSYM; j++) {
        uint16_t root = gf_exp[j];
        uint16_t acc = 0;
        for (int s = 0; s < BD_RS_N; s++)
            acc = bd_gf_mul(acc, root) ^ cw[s];
        syn[j - 1] = acc;
        nz |= acc;
    }
    return nz != 0;
}

// Correct in place; return symbols corrected or -1 when uncorrectable
int bd_rs_decode(uint16_t *cw, int *err_pos, int max_pos)
{
    uint16_t syn[BD_RS_NSYM];
    if (!bd_rs_syndromes(cw, syn))
        return 0;

    // Berlekamp-Massey
    uint16_t lambda[BD_RS_NSYM + 1] = {1}, prev[BD_RS_NSYM + 1] = {1}, tmp[BD_RS_NSYM + 1];
    int deg = 0, shift = 1;
    uint16_t prev_disc = 1;
    for (int r = 0; r < BD_RS_NSYM; r++) {
        uint16_t disc = syn[r];
        for (int i = 1; i <= deg; i++)
            disc ^= bd_gf_mul(lambda[i], syn[r - i]);
        if (!disc) {
            shift++;
            continue;
        }
        uint16_t scale = bd_gf_mul(disc, gf_inv(prev_disc));
        memcpy(tmp, lambda, sizeof(tmp));
        for (int i = 0; i + shift <= BD_RS_NSYM; i++)
            lambda[i + shift] ^= bd_gf_mul(scale, prev[i]);
        if (2 * deg <= r) {
            deg = r + 1 - deg;
            memcpy(prev, tmp, sizeof(prev));
            prev_disc = disc;
            shift = 1;
        } else {
            shift++;
        }
    }
    if (deg > BD_RS_T)
        return -1;

    // Omega = S(x) Lambda(x) mod x^30
    uint16_t omega[BD_RS_NSYM];
    for (int i = 0; i < BD_RS_NSYM; i++) {
        uint16_t acc = 0;
        for (int j = 0; j <= i && j <= deg; j++)
            acc ^= bd_gf_mul(lambda[j], syn[i - j]);
        omega[i] = acc;
    }

    // Chien search over all 544 positions, Forney values
    int found = 0;
    uint16_t values[BD_RS_T];
    int pos[BD_RS_T];
    for (int s = 0; s < BD_RS_N; s++) {
        int e = BD_RS_N - 1 - s;
        uint16_t xinv = bd_gf_pow(-e);
        uint16_t acc = 0, xp = 1;
        for (int i = 0; i <= deg; i++) {
            acc ^= bd_gf_mul(lambda[i], xp);
            xp = bd_gf_mul(xp, xinv);
        }
        if (acc)
            continue;
        if (found == BD_RS_T)
            return -1;
        uint16_t num = 0, den = 0;
        xp = 1;
        for (int i = 0; i < BD_RS_NSYM; i++) {
            num ^= bd_gf_mul(omega[i], xp);
            xp = bd_gf_mul(xp, xinv);
        }
        xp = 1;
        for (int i = 1; i <= deg; i += 2) {
            den ^= bd_gf_mul(lambda[i], xp);
            xp = bd_gf_mul(xp, bd_gf_mul(xinv, xinv));
        }
        if (!den)
            return -1;
        pos[found] = s;
        values[found] = bd_gf_mul(num, gf_inv(den));
        found++;
    }
    if (found != deg)
        return -1;
    for (int i = 0; i < found; i++) {
        cw[pos[i]] ^= values[i];
        if (err_pos && i < max_pos)
            err_pos[i] = pos[i];
    }
    return found;
}

#ifdef __cplusplus
}
#endif
