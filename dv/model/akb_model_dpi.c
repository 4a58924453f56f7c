/* DPI-C wrapper of the reference model */
#include <stdint.h>

#include "svdpi.h"
#include "akb_model.h"

#ifdef __cplusplus
extern "C" {
#endif

void *akb_model_dpi_new(int max_width_mbs, int cabac_en, int transform_8x8_en, int high422_en)
{
    return akb_model_new(max_width_mbs, cabac_en, transform_8x8_en, high422_en);
}

void akb_model_dpi_push_beat(void *handle, const svBitVecVal *beat, svBit last)
{
    akb_model *m = (akb_model *)handle;
    uint32_t words[8];
    for (int i = 0; i < 8; i++)
        words[i] = (uint32_t)beat[i];
    akb_model_push_beat(m, words, last);
}

int akb_model_dpi_nal_ready(void *handle)
{
    akb_model *m = (akb_model *)handle;
    return akb_model_nal_ready(m);
}

int akb_model_dpi_nal_len(void *handle)
{
    akb_model *m = (akb_model *)handle;
    return akb_model_nal_len(m);
}

unsigned char akb_model_dpi_nal_byte(void *handle, int index)
{
    akb_model *m = (akb_model *)handle;
    const uint8_t *data = akb_model_nal_data(m);
    if (!data || index < 0 || index >= akb_model_nal_len(m))
        return 0;
    return data[index];
}

int akb_model_dpi_nal_tag(void *handle)
{
    akb_model *m = (akb_model *)handle;
    return akb_model_nal_tag(m);
}

int akb_model_dpi_nal_aborted(void *handle)
{
    akb_model *m = (akb_model *)handle;
    return akb_model_nal_aborted(m);
}

int akb_model_dpi_nal_min_len(void *handle)
{
    akb_model *m = (akb_model *)handle;
    return akb_model_nal_min_len(m);
}

void akb_model_dpi_nal_pop(void *handle)
{
    akb_model *m = (akb_model *)handle;
    akb_model_nal_pop(m);
}

int akb_model_dpi_stat_ready(void *handle)
{
    akb_model *m = (akb_model *)handle;
    return akb_model_stat_ready(m);
}

unsigned long long akb_model_dpi_stat_peek(void *handle)
{
    akb_model *m = (akb_model *)handle;
    return akb_model_stat_peek(m);
}

unsigned int akb_model_dpi_stat_min_bytes(void *handle)
{
    akb_model *m = (akb_model *)handle;
    return akb_model_stat_min_bytes(m);
}

void akb_model_dpi_stat_pop(void *handle)
{
    akb_model *m = (akb_model *)handle;
    akb_model_stat_pop(m);
}

unsigned int akb_model_dpi_err_sticky(void *handle)
{
    akb_model *m = (akb_model *)handle;
    return akb_model_err_sticky(m);
}

unsigned int akb_model_dpi_err_count(void *handle)
{
    akb_model *m = (akb_model *)handle;
    return akb_model_err_count(m);
}

unsigned int akb_model_dpi_err_first(void *handle)
{
    akb_model *m = (akb_model *)handle;
    return akb_model_err_first(m);
}

unsigned int akb_model_dpi_err_first_mb(void *handle)
{
    akb_model *m = (akb_model *)handle;
    return akb_model_err_first_mb(m);
}

unsigned int akb_model_dpi_err_first_ingress(void *handle)
{
    akb_model *m = (akb_model *)handle;
    return akb_model_err_first_of(m, 0);
}

unsigned int akb_model_dpi_err_first_ingress_mb(void *handle)
{
    akb_model *m = (akb_model *)handle;
    return akb_model_err_first_mb_of(m, 0);
}

unsigned int akb_model_dpi_err_first_coder(void *handle)
{
    akb_model *m = (akb_model *)handle;
    return akb_model_err_first_of(m, 1);
}

unsigned int akb_model_dpi_err_first_coder_mb(void *handle)
{
    akb_model *m = (akb_model *)handle;
    return akb_model_err_first_mb_of(m, 1);
}

void akb_model_dpi_clear_errors(void *handle)
{
    akb_model *m = (akb_model *)handle;
    akb_model_clear_errors(m);
}

void akb_model_dpi_reset(void *handle)
{
    akb_model *m = (akb_model *)handle;
    akb_model_reset(m);
}

unsigned long long akb_model_dpi_count(void *handle, const char *name)
{
    akb_model *m = (akb_model *)handle;
    return akb_model_count(m, name);
}

void akb_model_dpi_clear_count(void *handle, const char *name)
{
    akb_model *m = (akb_model *)handle;
    akb_model_clear_count(m, name);
}

void akb_model_dpi_free(void *handle)
{
    akb_model *m = (akb_model *)handle;
    akb_model_free(m);
}

#ifdef __cplusplus
}
#endif
