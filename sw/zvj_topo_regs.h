#ifndef ZVJ_TOPO_REGS_H
#define ZVJ_TOPO_REGS_H

#include <math.h>
#include <stdint.h>

/* ALGORITHMS, defined before inclusion for the reduced build */
#ifndef ZVJ_TOPO_N_ALGO
#define ZVJ_TOPO_N_ALGO 8
#endif
#define ZVJ_TOPO_N_ALGO_MAX 8

/* IDENTIFICATION, read only */
#define ZVJ_TOPO_ID 0x000u
#define ZVJ_TOPO_ID_VALUE 0x5A565401u

#define ZVJ_TOPO_VERSION 0x004u
#define ZVJ_TOPO_VERSION_VALUE 0x00000100u
#define ZVJ_TOPO_VERSION_MINOR_SHIFT 0u
#define ZVJ_TOPO_VERSION_MINOR_MASK 0x000000FFu
#define ZVJ_TOPO_VERSION_MAJOR_SHIFT 8u
#define ZVJ_TOPO_VERSION_MAJOR_MASK 0x0000FF00u

/* CONTROL AND COMMIT, write only, read 0 */
#define ZVJ_TOPO_CONTROL 0x008u
#define ZVJ_TOPO_CONTROL_CLEAR_SHIFT 0u
#define ZVJ_TOPO_CONTROL_CLEAR_MASK 0x00000001u /* clears every counter, not STICKY */

#define ZVJ_TOPO_COMMIT 0x00Cu
#define ZVJ_TOPO_COMMIT_COMMIT_SHIFT 0u
#define ZVJ_TOPO_COMMIT_COMMIT_MASK 0x00000001u /* needs byte strobe 0 */

/* STATUS, read only */
#define ZVJ_TOPO_STATUS 0x010u
#define ZVJ_TOPO_STATUS_PENDING_SHIFT 0u
#define ZVJ_TOPO_STATUS_PENDING_MASK 0x00000001u

/* STICKY, write 1 to clear */
#define ZVJ_TOPO_STICKY 0x014u
#define ZVJ_TOPO_STICKY_MALFORMED_SHIFT 0u
#define ZVJ_TOPO_STICKY_MALFORMED_MASK 0x00000001u
#define ZVJ_TOPO_STICKY_REFUSED_SHIFT 1u
#define ZVJ_TOPO_STICKY_REFUSED_MASK 0x00000002u
#define ZVJ_TOPO_STICKY_STRAY_SHIFT 2u
#define ZVJ_TOPO_STICKY_STRAY_MASK 0x00000004u
#define ZVJ_TOPO_STICKY_INDEX_SHIFT 3u
#define ZVJ_TOPO_STICKY_INDEX_MASK 0x00000008u

/* COUNTERS, 32 bits, saturating, read only */
#define ZVJ_TOPO_FRAMES 0x020u
#define ZVJ_TOPO_MALFORMED 0x024u
#define ZVJ_TOPO_REFUSED 0x028u
#define ZVJ_TOPO_STRAY 0x02Cu

#define ZVJ_TOPO_FIRED_BASE 0x040u
#define ZVJ_TOPO_FIRED_STRIDE 4u
#define ZVJ_TOPO_FIRED(a) (ZVJ_TOPO_FIRED_BASE + ZVJ_TOPO_FIRED_STRIDE * (unsigned)(a))

/* ALGORITHM SETTINGS, staged, taken by the first frame after a commit */
#define ZVJ_TOPO_ALGO_BASE 0x100u
#define ZVJ_TOPO_ALGO_STRIDE 0x20u
#define ZVJ_TOPO_ALGO(a) (ZVJ_TOPO_ALGO_BASE + ZVJ_TOPO_ALGO_STRIDE * (unsigned)(a))

#define ZVJ_TOPO_ALGO_CTRL_OFFSET 0x00u
#define ZVJ_TOPO_LEG_A_OFFSET 0x04u
#define ZVJ_TOPO_LEG_A_ET_OFFSET 0x08u
#define ZVJ_TOPO_LEG_B_OFFSET 0x0Cu
#define ZVJ_TOPO_LEG_B_ET_OFFSET 0x10u
#define ZVJ_TOPO_DELTA_OFFSET 0x14u
#define ZVJ_TOPO_DR2_OFFSET 0x18u
#define ZVJ_TOPO_MASS_OFFSET 0x1Cu

#define ZVJ_TOPO_ALGO_CTRL(a) (ZVJ_TOPO_ALGO(a) + ZVJ_TOPO_ALGO_CTRL_OFFSET)
#define ZVJ_TOPO_LEG_A(a) (ZVJ_TOPO_ALGO(a) + ZVJ_TOPO_LEG_A_OFFSET)
#define ZVJ_TOPO_LEG_A_ET(a) (ZVJ_TOPO_ALGO(a) + ZVJ_TOPO_LEG_A_ET_OFFSET)
#define ZVJ_TOPO_LEG_B(a) (ZVJ_TOPO_ALGO(a) + ZVJ_TOPO_LEG_B_OFFSET)
#define ZVJ_TOPO_LEG_B_ET(a) (ZVJ_TOPO_ALGO(a) + ZVJ_TOPO_LEG_B_ET_OFFSET)
#define ZVJ_TOPO_DELTA(a) (ZVJ_TOPO_ALGO(a) + ZVJ_TOPO_DELTA_OFFSET)
#define ZVJ_TOPO_DR2(a) (ZVJ_TOPO_ALGO(a) + ZVJ_TOPO_DR2_OFFSET)
#define ZVJ_TOPO_MASS(a) (ZVJ_TOPO_ALGO(a) + ZVJ_TOPO_MASS_OFFSET)

#define ZVJ_TOPO_ALGO_CTRL_ENABLE_SHIFT 0u
#define ZVJ_TOPO_ALGO_CTRL_ENABLE_MASK 0x00000001u

/* LEG_A and LEG_B */
#define ZVJ_TOPO_LEG_LIST_SHIFT 0u
#define ZVJ_TOPO_LEG_LIST_MASK 0x00000003u
#define ZVJ_TOPO_LEG_RANK_SHIFT 4u
#define ZVJ_TOPO_LEG_RANK_MASK 0x000000F0u /* slots of rank below RANK qualify */
#define ZVJ_TOPO_LEG_ISO_SHIFT 8u
#define ZVJ_TOPO_LEG_ISO_MASK 0x00000100u
#define ZVJ_TOPO_LEG_ETA_MIN_SHIFT 16u
#define ZVJ_TOPO_LEG_ETA_MIN_MASK 0x003F0000u
#define ZVJ_TOPO_LEG_ETA_MAX_SHIFT 24u
#define ZVJ_TOPO_LEG_ETA_MAX_MASK 0x3F000000u

#define ZVJ_TOPO_LIST_JET 0u
#define ZVJ_TOPO_LIST_EG 1u
#define ZVJ_TOPO_LIST_TAU 2u
#define ZVJ_TOPO_LIST_NONE 3u

/* LEG_A_ET and LEG_B_ET, 0.5 GeV */
#define ZVJ_TOPO_LEG_ET_MIN_SHIFT 0u
#define ZVJ_TOPO_LEG_ET_MIN_MASK 0x0000FFFFu

/* WINDOWS, bounds included */
#define ZVJ_TOPO_DELTA_DETA_MIN_SHIFT 0u
#define ZVJ_TOPO_DELTA_DETA_MIN_MASK 0x0000003Fu
#define ZVJ_TOPO_DELTA_DETA_MAX_SHIFT 8u
#define ZVJ_TOPO_DELTA_DETA_MAX_MASK 0x00003F00u
#define ZVJ_TOPO_DELTA_DPHI_MIN_SHIFT 16u
#define ZVJ_TOPO_DELTA_DPHI_MIN_MASK 0x003F0000u
#define ZVJ_TOPO_DELTA_DPHI_MAX_SHIFT 24u
#define ZVJ_TOPO_DELTA_DPHI_MAX_MASK 0x3F000000u

#define ZVJ_TOPO_DR2_MIN_SHIFT 0u
#define ZVJ_TOPO_DR2_MIN_MASK 0x00001FFFu
#define ZVJ_TOPO_DR2_MAX_SHIFT 16u
#define ZVJ_TOPO_DR2_MAX_MASK 0x1FFF0000u

#define ZVJ_TOPO_MASS_MIN_SHIFT 0u
#define ZVJ_TOPO_MASS_MIN_MASK 0x0000FFFFu
#define ZVJ_TOPO_MASS_MAX_SHIFT 16u
#define ZVJ_TOPO_MASS_MAX_MASK 0xFFFF0000u

/* MASS CODE of a mass in GeV, exponent in [15:10], fraction in [9:0] */
#define ZVJ_TOPO_MASS_FRAC_BITS 10u
#define ZVJ_TOPO_MASS_V_SHIFT 19

/* V = m^2 * 2^19 is split by frexp, which is exact, so the exponent and the
 * fraction bits are those of V itself with no rounding of a logarithm. A mass
 * with V below 1 gives 0 and one with V of 2^64 or more gives 0xFFFF, because
 * the 6-bit exponent holds neither. */
static inline uint16_t zvj_topo_mass_code(double mass_gev) {
  double v;
  double mantissa;
  int exponent;
  unsigned fraction;

  if (!(mass_gev > 0.0)) return 0u;
  v = ldexp(mass_gev * mass_gev, ZVJ_TOPO_MASS_V_SHIFT);
  if (v < 1.0) return 0u;
  if (v >= ldexp(1.0, 64)) return 0xFFFFu;

  mantissa = frexp(v, &exponent); /* v = mantissa * 2^exponent, mantissa in [0.5, 1) */
  exponent -= 1;
  fraction = (unsigned)floor((2.0 * mantissa - 1.0) * (double)(1u << ZVJ_TOPO_MASS_FRAC_BITS));
  return (uint16_t)(((unsigned)exponent << ZVJ_TOPO_MASS_FRAC_BITS) | fraction);
}

#endif
