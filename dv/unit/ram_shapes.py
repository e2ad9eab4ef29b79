"""ASAP7 RAM macro shapes and the RAM wrappers' choice among them."""

# Name: depth, width and area in square microns, from the platform's LEF and Liberty
ONE_PORT = {
    "fakeram_32x46": (32, 46, 61.810),
    "fakeram_64x20": (64, 20, 53.748),
    "fakeram7_64x21": (64, 21, 56.435),
    "fakeram_64x22": (64, 22, 59.122),
    "fakeram7_64x25": (64, 25, 67.185),
    "fakeram7_64x28": (64, 28, 75.247),
    "fakeram7_128x64": (128, 64, 343.985),
    "fakeram7_256x32": (256, 32, 343.985),
    "fakeram7_256x34": (256, 34, 365.484),
    "fakeram_256x64": (256, 64, 687.971),
    "fakeram_256x128": (256, 128, 1375.941),
    "fakeram7_256x256": (256, 256, 2751.883),
    "fakeram_512x8": (512, 8, 171.993),
    "fakeram7_2048x39": (2048, 39, 3353.857),
}
REGISTER_FILE = {
    "fakeregfile_32x46": (32, 46, 82.413),
    "fakeregfile_64x64": (64, 64, 229.324),
    "fakeregfile_128x64": (128, 64, 275.188),
}

MACRO_MIN_DEPTH = 32
FLOP_LIMIT_BITS = 4096


def tiling(shapes, width, depth):
    """The shape a wrapper must use, with its rows and columns, or None for flops.

    Areas count in whole square microns, then the fewest tiles wins, then the
    shape listed first.
    """
    if depth < MACRO_MIN_DEPTH and width * depth <= FLOP_LIMIT_BITS:
        return None
    best = None
    for order, (name, (tile_depth, tile_width, area)) in enumerate(shapes.items()):
        rows = -(-depth // tile_depth)
        columns = -(-width // tile_width)
        key = (rows * columns * round(area), rows * columns, order)
        if best is None or key < best[0]:
            best = (key, name, tile_depth, tile_width, rows, columns)
    _, name, tile_depth, tile_width, rows, columns = best
    return name, tile_depth, tile_width, rows, columns


def check_tiling(ram, shapes, width, depth):
    """Check the tiles a wrapper instance built against tiling()."""
    expected = tiling(shapes, width, depth)
    if expected is None:
        assert hasattr(ram, "g_flop"), f"{width}x{depth} should be flops"
        return "flops"
    name, tile_depth, tile_width, rows, columns = expected
    assert int(ram.g_macro.TILE_DEPTH.value) == tile_depth, f"{width}x{depth}: tile depth"
    assert int(ram.g_macro.TILE_WIDTH.value) == tile_width, f"{width}x{depth}: tile width"
    assert int(ram.g_macro.ROWS.value) == rows, f"{width}x{depth}: rows"
    assert int(ram.g_macro.COLUMNS.value) == columns, f"{width}x{depth}: columns"
    return f"{rows} x {columns} {name}"
