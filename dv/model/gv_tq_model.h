#ifndef GV_TQ_MODEL_H
#define GV_TQ_MODEL_H

#ifdef __cplusplus
extern "C" {
#endif

enum { GV_LEVEL_CLAMP = 2063 };

/* frame zigzag scan, H.264 Table 8-13: scan index to raster position */
extern const int gv_zigzag4x4[16];

void gv_ref_fwd4x4(const int *res16, int *coef16);
void gv_ref_quant4x4(const int *coef16, int qp, int intra, int ac_only, int *level16);
void gv_ref_luma_dc(const int *dc16, int qp, int *level16, int *dcrec16);
void gv_ref_chroma_dc(const int *dc4, int qpc, int intra, int *level4, int *dcrec4);
void gv_ref_dequant_idct4x4(const int *level16, int qp, int use_dc, int dc, int *res16);
int gv_ref_chroma_qp(int qp);
void gv_ref_recon4x4(const int *pred16, const int *res16, int *recon16);

#ifdef __cplusplus
}
#endif

#endif
