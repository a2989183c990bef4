"""The core's units as the synthesis and layout reports name them, and the split of an instance path by unit."""

CORE_UNITS = ("u_core/u_fetch", "u_core/u_scalar", "u_core/u_vector", "u_core/u_window", "u_core/u_pixel",
              "u_host", "u_stream_in", "u_stream_out", "u_dmem", "u_dma")


def split_unit(name, units=CORE_UNITS):
    """Return (unit, the path's parts below it) for the first unit of units that holds name, else None."""
    parts = name.split("/")
    for depth in (2, 1):
        unit = "/".join(parts[:depth])
        if len(parts) > depth and unit in units:
            return unit, parts[depth:]
    return None
