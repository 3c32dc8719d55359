/* ============================================================================
 * cwk_pcd_chan.h : double-precision downstream channel and receivers
 * ============================================================================ */

#ifndef CWK_PCD_CHAN_H
#define CWK_PCD_CHAN_H

#ifdef __cplusplus
extern "C" {
#endif

typedef struct pcd_chan pcd_chan;

/* channel of num_lines lines on tones tones spread evenly over the band,
   FEXT couplings drawn in [fext_lo_db, fext_hi_db] dB, bit loadings 2..15
   per (line, tone) */
pcd_chan *pcd_chan_new(int num_lines, int tones, unsigned seed, double fext_lo_db,
                       double fext_hi_db);
void pcd_chan_free(pcd_chan *c);

/* the coefficient packet of tone t in packet order (beat 0 = header), each
   beat as four 32-bit words, low word first; returns the beat count */
int pcd_chan_packet(pcd_chan *c, int tone, unsigned tag, unsigned words[][4]);

/* a random data symbol's points and modulo codes of tone t (u on the odd grid
   of 64 LSB within each code's range) */
void pcd_chan_points(pcd_chan *c, int tone, short u_re[16], short u_im[16],
                     unsigned char code[16]);

/* the block's output x for tone t with the u of the last pcd_chan_points
   call for that tone: channel, each receiver's FEQ and modulo, residual of
   each (line, tone), and the double-precision precoder with the same
   quantized coefficients for the comparison */
void pcd_chan_receive(pcd_chan *c, int tone, const short x_re[16], const short x_im[16]);

/* after the symbols: fraction of (line, tone) pairs whose residual is at
   least 45 dB below the direct signal, and the mean, 95th percentile and
   worst excess over pairs of the block's residual over the double-precision
   precoder's in dB */
void pcd_chan_result(const pcd_chan *c, double *pairs_at_45db, double *excess_db_mean,
                     double *excess_db_p95, double *excess_db_worst);

#ifdef __cplusplus
}
#endif

#endif
