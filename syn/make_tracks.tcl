# Routing tracks on the standard cell grid of SG13G2

# The tech LEF gives the horizontal layers (Metal1, Metal3, Metal5) a pitch
# of 0.42 um, which divides the 3.78 um row, and the vertical layers (Metal2,
# Metal4) a pitch of 0.48 um, the site width. The platform's own track file
# predates the PDK's swap of the layer directions and still has 0.48 um
# horizontal and 0.42 um vertical tracks, which leave every cell pin on a
# different grid phase from row to row and site to site. We use the LEF
# pitches on both axes of every routing layer.
make_tracks Metal1 -x_offset 0.0 -x_pitch 0.48 -y_offset 0.0 -y_pitch 0.42
make_tracks Metal2 -x_offset 0.0 -x_pitch 0.48 -y_offset 0.0 -y_pitch 0.42
make_tracks Metal3 -x_offset 0.0 -x_pitch 0.48 -y_offset 0.0 -y_pitch 0.42
make_tracks Metal4 -x_offset 0.0 -x_pitch 0.48 -y_offset 0.0 -y_pitch 0.42
make_tracks Metal5 -x_offset 0.0 -x_pitch 0.48 -y_offset 0.0 -y_pitch 0.42

# top metals carry only the power grid, as in the platform
make_tracks TopMetal1 -x_offset 1.46 -x_pitch 2.28 -y_offset 1.46 -y_pitch 2.28
make_tracks TopMetal2 -x_offset 2.0 -x_pitch 4.0 -y_offset 2.0 -y_pitch 4.0
